// Motueka-RSP top-level tests

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "mrs_tb.h"

using mrs_tb::Beat;
using mrs_tb::Scene;
using mrs_tb::Settings;
using mrs_tb::Testbench;

namespace {

const uint64_t kRingBase = 0x20000000;
const uint32_t kId = 0x4D520103;
std::vector<uint32_t> reset_list;
uint32_t elevation_pairs_needed = 0;
const uint32_t kStatusModelMask = 0x183;

std::string plusarg(int argc, char **argv, const std::string &name, const std::string &fallback) {
  const std::string prefix = "+" + name + "=";
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return argv[k] + prefix.size();
  return fallback;
}

void check(Testbench &tb, bool condition, const std::string &message) {
  if (condition)
    std::printf("  ok: %s\n", message.c_str());
  else
    tb.fail(message);
}

// Bring-up steps

void load_small_tables(Testbench &tb, const Scene &scene, uint32_t scene_set, uint32_t set) {
  for (const auto &table : scene.sets.at(scene_set)) tb.write_table(table.first, set, table.second, 0);
}

void load_large_tables(Testbench &tb, const Scene &scene) {
  tb.apb_write(MRS_REG_CTRL, 2, 0);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_STATUS) & (1u << 5)); }, 2000000,
               "angle stage idle");
  for (const auto &table : scene.large) tb.write_table(table.first, 0, table.second, 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
}

void bring_up(Testbench &tb, const Scene &scene, uint32_t ring_log, uint32_t config = 0,
              bool commit = true, bool large = true) {
  std::printf("bring-up: ring of %u entries, configuration %u\n", 1u << ring_log, config);
  tb.setup_ring(kRingBase, ring_log);
  tb.apb_write(MRS_REG_IRQ_ENABLE, 0x1F, 0);
  tb.apb_write(MRS_REG_COAL_COUNT, 8, 0);
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 4000, 0);
  for (uint32_t set = 0; set < scene.sets.size() && set < 2; set++)
    load_small_tables(tb, scene, set, set);
  if (large) load_large_tables(tb, scene);
  tb.write_config(scene.configs.at(config));
  if (commit) tb.commit(0);
}

void stream_frame(Testbench &tb, const Scene &scene, uint32_t index) {
  tb.queue_beats(scene.frames.at(index).beats);
}

bool wait_frames(Testbench &tb, uint32_t count, uint64_t limit) {
  return tb.run_until([&] { return tb.frames_done() >= count; }, limit, "frame summaries");
}

// Let the consumer take every entry the model expects
void drain_ring(Testbench &tb, uint64_t limit = 2000000) {
  tb.run_until([&] { return tb.stream_idle() && tb.ring_idle(); }, limit, "ring drained");
  tb.consume();
}

void quiet_checks(Testbench &tb) {
  std::printf("registers at a quiet point\n");
  tb.check_registers_against_model(
      {MRS_REG_CNT_FRAMES, MRS_REG_CNT_ABORTS, MRS_REG_CNT_DISCARD, MRS_REG_CNT_INTERFERENCE,
       MRS_REG_CNT_LINES, MRS_REG_CNT_RANGE_SAT, MRS_REG_CNT_DOPPLER_SAT,
       MRS_REG_CNT_RING_ERRORS, MRS_REG_CNT_SNAP_ERRORS, MRS_REG_CNT_FRAMES_DONE,
       MRS_REG_CNT_FORMAT_ERRORS, MRS_REG_CLIP_FLAGS, MRS_REG_ERR_STATUS, MRS_REG_FRAME_NEXT,
       MRS_REG_RING_HEAD});
  const uint32_t status = tb.apb_read(MRS_REG_STATUS, 0);
  const uint32_t expected = mrs_model_register(tb.model(), MRS_REG_STATUS);
  check(tb, (status & kStatusModelMask) == (expected & kStatusModelMask) && !(status & 0x3C),
        "STATUS 0x" + std::to_string(status) + " idle and as the model");
  const uint32_t irq = tb.apb_read(MRS_REG_IRQ_STATUS, 0);
  const uint32_t model_irq = mrs_model_register(tb.model(), MRS_REG_IRQ_STATUS);
  check(tb, (irq & 0xE) == (model_irq & 0xE),
        "IRQ_STATUS frame-done, abort and error bits " + std::to_string(irq & 0xE) +
            ", model " + std::to_string(model_irq & 0xE));
}

void ring_totals(Testbench &tb) {
  const uint32_t entries = mrs_model_entry_count(tb.model());
  check(tb, tb.entries_consumed() == entries,
        std::to_string(tb.entries_consumed()) + " of " + std::to_string(entries) +
            " ring entries consumed");
  std::printf("  %u records matched the model bit for bit\n", tb.records_checked());
}

// Configuration image of a scene configuration
std::array<uint32_t, MRS_CFG_WORDS> scene_config(const Scene &scene, uint32_t index) {
  std::array<uint32_t, MRS_CFG_WORDS> cfg{};
  for (const auto &entry : scene.configs.at(index)) {
    const uint32_t word = (entry.first - MRS_REG_CFG_BASE) / 4;
    if (word < MRS_CFG_WORDS) cfg[word] = entry.second;
  }
  return cfg;
}

uint64_t cfg_base(const std::array<uint32_t, MRS_CFG_WORDS> &cfg, int lo) {
  return (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u);
}

bool frame_bfp(Testbench &tb, uint32_t frame) {
  uint32_t cfg[MRS_CFG_WORDS] = {};
  return mrs_model_frame_config(tb.model(), frame, cfg) && (cfg[MRS_CFG_CUBE_FORMAT] & 1);
}

// Fill every cube buffer that the scene names with random bytes
void fill_buffers(Testbench &tb, const Scene &scene, uint64_t seed) {
  std::vector<uint64_t> bases;
  for (uint32_t index = 0; index < scene.configs.size(); index++) {
    const auto cfg = scene_config(scene, index);
    for (int lo : {MRS_CFG_RC_BASE0_LO, MRS_CFG_RC_BASE1_LO, MRS_CFG_DC_BASE0_LO,
                   MRS_CFG_DC_BASE1_LO}) {
      const uint64_t base = cfg_base(cfg, lo);
      if (std::find(bases.begin(), bases.end(), base) == bases.end()) bases.push_back(base);
    }
  }
  for (size_t k = 0; k < bases.size(); k++)
    tb.fill_random(bases[k], MRS_CUBE_BYTES, seed * 1000003 + k);
  std::printf("random fill: %zu cube buffers of %u bytes\n", bases.size(), MRS_CUBE_BYTES);
}

// Ring entries of one frame as the consumer took them
struct FrameEntries {
  std::vector<std::array<uint32_t, 8>> records;
  bool summary = false;
  uint32_t summary_flags = 0;
  uint32_t el_pairs = 0;
};

uint32_t record_range(const std::array<uint32_t, 8> &words) { return words[1] & 0xFF; }
uint32_t record_flags(const std::array<uint32_t, 8> &words) { return (words[1] >> 24) & 0xFF; }

FrameEntries frame_entries(const Testbench &tb, uint32_t frame) {
  FrameEntries result;
  for (const auto &entry : tb.entries()) {
    if ((entry.words[0] & 0xFFFF) != frame) continue;
    if ((entry.words[0] >> 30) == 1) result.records.push_back(entry.words);
    if ((entry.words[0] >> 30) == 2) {
      result.summary = true;
      result.summary_flags = (entry.words[3] >> 16) & 0x7FF;
      result.el_pairs = (entry.words[5] >> 16) & 0x1FFF;
    }
  }
  return result;
}

// DDM fields of a record
struct DdmFields {
  int32_t doppler_full;
  uint32_t rotation;
  int32_t exponent;
  bool weak;
};

int32_t sign_extend(uint32_t value, int width) {
  return static_cast<int32_t>(value << (32 - width)) >> (32 - width);
}

uint32_t record_doppler(const std::array<uint32_t, 8> &words) { return (words[1] >> 8) & 0x7F; }

DdmFields record_ddm(const std::array<uint32_t, 8> &words) {
  return {sign_extend(words[5] & 0xFFF, 12), (words[5] >> 16) & 0xF,
          sign_extend((words[5] >> 24) & 0x1F, 5), ((words[1] >> 31) & 1) != 0};
}

bool frame_ddm(Testbench &tb, uint32_t frame) {
  uint32_t cfg[MRS_CFG_WORDS] = {};
  return mrs_model_frame_config(tb.model(), frame, cfg) && (cfg[MRS_CFG_MIMO_MODE] & 1);
}

// What the records of DDM frames showed
struct DdmTally {
  uint32_t records = 0;
  uint32_t failed = 0;
  uint32_t wraps = 0;
  uint32_t weak = 0;
  uint32_t scaled = 0;
  int32_t exponent_low = 99;
  int32_t exponent_high = -99;

  void add(const DdmTally &other) {
    records += other.records;
    failed += other.failed;
    wraps += other.wraps;
    weak += other.weak;
    scaled += other.scaled;
    exponent_low = std::min(exponent_low, other.exponent_low);
    exponent_high = std::max(exponent_high, other.exponent_high);
  }
};

// Check the DDM fields of one frame's records and summary against the rules of
// its mode, without the model. TDM records have them all zero. A DDM record has
// a rotation below M, an exponent from -16 to 6 and a full Doppler index that
// follows from its folded bin and rotation, unless its snapshot failed, which
// gives fixed values.
DdmTally check_mode_fields(Testbench &tb, uint32_t frame) {
  DdmTally tally;
  uint32_t cfg[MRS_CFG_WORDS] = {};
  if (!mrs_model_frame_config(tb.model(), frame, cfg)) {
    tb.fail("frame " + std::to_string(frame) + " unknown to the model");
    return tally;
  }
  const bool ddm = cfg[MRS_CFG_MIMO_MODE] & 1;
  const int32_t m = static_cast<int32_t>(cfg[MRS_CFG_N_TX]);
  const uint32_t n_ddm = cfg[MRS_CFG_N_DDM];
  const FrameEntries entries = frame_entries(tb, frame);
  uint32_t broken = 0;
  for (const auto &words : entries.records) {
    const DdmFields fields = record_ddm(words);
    const uint32_t bin = record_doppler(words);
    const int32_t signed_bin = bin < 64 ? int32_t(bin) : int32_t(bin) - 128;
    if (!ddm) {
      broken += fields.doppler_full || fields.rotation || fields.exponent || fields.weak;
      continue;
    }
    tally.records++;
    if (record_flags(words) & 2) {
      tally.failed++;
      broken += fields.rotation || fields.exponent || fields.weak || fields.doppler_full != signed_bin;
      continue;
    }
    int32_t full = signed_bin + 128 * int32_t(fields.rotation);
    if (full >= 64 * m) full -= 128 * m;
    broken += int32_t(fields.rotation) >= m || fields.exponent < -16 || fields.exponent > 6 ||
              fields.doppler_full != full;
    tally.wraps += fields.rotation + n_ddm > uint32_t(m);
    tally.weak += fields.weak;
    tally.scaled += fields.exponent != 0;
    tally.exponent_low = std::min(tally.exponent_low, fields.exponent);
    tally.exponent_high = std::max(tally.exponent_high, fields.exponent);
  }
  const bool flagged = (entries.summary_flags >> 9) & 1;
  check(tb, entries.summary && flagged == ddm,
        "frame " + std::to_string(frame) + (ddm ? " DDM" : " TDM") + ", summary flag 9 " +
            std::to_string(flagged));
  check(tb, broken == 0,
        "frame " + std::to_string(frame) + ": DDM fields of " +
            std::to_string(entries.records.size()) + " records follow the rules of the mode (" +
            std::to_string(broken) + " do not)");
  return tally;
}

void report_tally(const DdmTally &tally) {
  if (!tally.records) {
    std::printf("DDM records: none\n");
    return;
  }
  std::printf("DDM records: %u, %u with a failed snapshot, exponents %d to %d, %u scaled, "
              "%u rotations that wrap, %u weak\n",
              tally.records, tally.failed, tally.exponent_low, tally.exponent_high, tally.scaled,
              tally.wraps, tally.weak);
}

// Exponents of the BFP cube writes so far
void report_exponents(Testbench &tb, bool every_value) {
  std::string text;
  bool all = true;
  for (uint32_t e = 0; e < 16; e++) {
    const uint64_t count = tb.bfp_exponents()[e];
    if (count) text += " " + std::to_string(e) + ":" + std::to_string(count);
    if (e <= 9 && !count) all = false;
  }
  std::printf("BFP blocks written by exponent:%s\n", text.empty() ? " none" : text.c_str());
  if (every_value) check(tb, all, "every exponent from 0 to 9 written in a BFP cube");
}

// Elevation DML fields of a record
struct ElevationFields {
  uint32_t count;
  bool edge;
  uint32_t index;
  int32_t frac;
  uint32_t index2;
};

ElevationFields record_elevation(const std::array<uint32_t, 8> &words) {
  const uint32_t word = words[6];
  return {word & 3, ((word >> 2) & 1) != 0, (word >> 8) & 0x3F, sign_extend((word >> 16) & 0xFF, 8),
          (word >> 24) & 0x3F};
}

bool frame_dmle(Testbench &tb, uint32_t frame) {
  uint32_t cfg[MRS_CFG_WORDS] = {};
  return mrs_model_frame_config(tb.model(), frame, cfg) && (cfg[MRS_CFG_DMLE_CTRL] & 1);
}

// What the records of frames with elevation DML on showed
struct ElevationTally {
  uint32_t records = 0;
  uint32_t singles = 0;
  uint32_t pairs = 0;
  uint32_t edges = 0;
  uint32_t skipped = 0;
  uint32_t skipped_between = 0;

  void add(const ElevationTally &other) {
    records += other.records;
    singles += other.singles;
    pairs += other.pairs;
    edges += other.edges;
    skipped += other.skipped;
    skipped_between += other.skipped_between;
  }
};

// Check the elevation fields of one frame's records and summary against the
// rules of the feature, without the model. A frame with the feature off has
// them all zero, and so has a record whose snapshot failed. A single target
// has no second index, and its edge flag marks vector 0 or 63 with no
// refinement. A pair has its lower index first and no refinement.
ElevationTally check_elevation_fields(Testbench &tb, uint32_t frame) {
  ElevationTally tally;
  const bool on = frame_dmle(tb, frame);
  const FrameEntries entries = frame_entries(tb, frame);
  uint32_t broken = 0, pairs = 0;
  int previous = -1, before_previous = -1;
  for (const auto &words : entries.records) {
    const ElevationFields el = record_elevation(words);
    const bool zero = !el.count && !el.edge && !el.index && !el.frac && !el.index2;
    const bool failed = record_flags(words) & 2;
    if (!on || failed) {
      broken += !zero;
      if (on) tally.skipped++;
    } else if (el.count == 1) {
      const bool at_edge = el.index == 0 || el.index == 63;
      broken += el.index2 != 0 || el.edge != at_edge || (el.edge && el.frac != 0);
      tally.singles++;
      tally.edges += el.edge;
    } else if (el.count == 2) {
      broken += el.edge || el.frac != 0 || el.index >= el.index2;
      tally.pairs++;
    } else {
      broken++;
    }
    pairs += el.count == 2;
    if (on) tally.records++;

    // A skipped detection with computed ones on both sides, in list order
    const int state = on ? (failed ? 0 : 1) : -1;
    if (state == 1 && previous == 0 && before_previous == 1) tally.skipped_between++;
    before_previous = previous;
    previous = state;
  }
  const bool flagged = (entries.summary_flags >> 10) & 1;
  check(tb, entries.summary && flagged == on && entries.el_pairs == pairs,
        "frame " + std::to_string(frame) + (on ? ", elevation DML on" : ", elevation DML off") +
            ": summary flag 10 " + std::to_string(flagged) + ", el_pairs " +
            std::to_string(entries.el_pairs) + " of " + std::to_string(pairs) + " records");
  check(tb, broken == 0,
        "frame " + std::to_string(frame) + ": elevation fields of " +
            std::to_string(entries.records.size()) + " records follow the rules (" +
            std::to_string(broken) + " do not)");
  return tally;
}

void report_elevation(const ElevationTally &tally) {
  std::printf("elevation records: %u, %u single targets, %u at an edge, %u pairs, %u skipped, "
              "%u skipped between computed ones\n",
              tally.records, tally.singles, tally.edges, tally.pairs, tally.skipped,
              tally.skipped_between);
}

// Records of a frame with two elevation targets, as the reader sees them
void print_elevation_pairs(Testbench &tb, uint32_t frame) {
  for (const auto &words : frame_entries(tb, frame).records) {
    const ElevationFields el = record_elevation(words);
    if (el.count == 2)
      std::printf("  frame %u range %u doppler %u: elevation pair %u and %u\n", frame,
                  record_range(words), record_doppler(words), el.index, el.index2);
  }
}

// Load table 8 for an element count under ANGLE_HOLD, once the angle stage is idle
void load_elevation_pairs(Testbench &tb, const Scene &scene, uint32_t length) {
  if (!scene.el_pair_tables.count(length)) {
    tb.fail("scene has no table 8 for " + std::to_string(length) + " elements");
    return;
  }
  tb.apb_write(MRS_REG_CTRL, 2, 0);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_STATUS) & (1u << 5)); }, 2000000,
               "angle stage idle");
  tb.write_table(MRS_TBL_EL_PAIR, 0, scene.el_pair_tables.at(length), 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
  std::printf("table 8 for %u elements loaded under ANGLE_HOLD\n", length);
}

// Tests

// Samples to point cloud over four frames from one configuration
void test_frames(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  wait_frames(tb, static_cast<uint32_t>(scene.frames.size()), 20000000);
  drain_ring(tb);
  ring_totals(tb);
  check(tb, tb.records_checked() > 0, "records were produced");

  // Check elevation fields of frames with the feature on
  for (uint32_t k = 0; k < scene.frames.size(); k++) {
    if (!frame_dmle(tb, k)) continue;
    const ElevationTally tally = check_elevation_fields(tb, k);
    std::printf("  frame %u: %u single targets, %u at an edge, %u pairs\n", k, tally.singles,
                tally.edges, tally.pairs);
    print_elevation_pairs(tb, k);
    if (elevation_pairs_needed)
      check(tb, tally.singles > 0 && tally.pairs >= elevation_pairs_needed,
            "frame " + std::to_string(k) + " has single targets and at least " +
                std::to_string(elevation_pairs_needed) + " elevation pairs");
  }
  quiet_checks(tb);

  // Interrupt status clears by writing one
  tb.apb_write(MRS_REG_IRQ_STATUS, 0x1F, 0);
  tb.apb_write(MRS_REG_ERR_STATUS, 0x1FF, 0);
  tb.run(4);
  check(tb, tb.apb_read(MRS_REG_IRQ_STATUS, 0) == 0 && !tb.irq(), "IRQ_STATUS cleared, irq low");
}

// Register reset values, unmapped and read-only addresses, byte strobes
void register_checks(Testbench &tb) {
  std::printf("registers after reset\n");
  std::vector<uint32_t> addrs = {MRS_REG_ID,          MRS_REG_CTRL,         MRS_REG_IRQ_STATUS,
                                 MRS_REG_IRQ_ENABLE,  MRS_REG_ERR_STATUS,   MRS_REG_FRAME_NEXT,
                                 MRS_REG_COAL_COUNT,  MRS_REG_COAL_TIMEOUT, MRS_REG_RING_BASE_LO,
                                 MRS_REG_RING_BASE_HI, MRS_REG_RING_SIZE,   MRS_REG_RING_HEAD,
                                 MRS_REG_RING_TAIL,   MRS_REG_TBL_SEL,      MRS_REG_TBL_INDEX,
                                 MRS_REG_TBL_DATA,    MRS_REG_CNT_FRAMES,   MRS_REG_CLIP_FLAGS,
                                 MRS_REG_CNT_FORMAT_ERRORS};
  for (uint32_t k = 0; k < MRS_CFG_WORDS; k++) addrs.push_back(MRS_REG_CFG_BASE + 4 * k);
  tb.check_registers_against_model(addrs);
  check(tb, (tb.apb_read(MRS_REG_STATUS, 0) & 0xFFFFFE7F) == 0, "STATUS idle after reset");

  // Unmapped and read-only addresses give PSLVERR and change nothing
  for (uint32_t addr : {0x044u, 0x0B4u, 0x180u, 0x200u, 0xFFFCu}) {
    tb.apb_read(addr, 1);
    tb.apb_write(addr, 0xFFFFFFFF, 1);
  }
  tb.apb_write(MRS_REG_ID, 0, 1);
  tb.apb_write(MRS_REG_RING_HEAD, 5, 1);
  tb.apb_write(MRS_REG_CNT_LINES, 5, 1);
  tb.apb_write(MRS_REG_CNT_FORMAT_ERRORS, 5, 1);

  // Byte strobes and unused bits
  tb.apb_write(MRS_REG_CFG_BASE + 4 * MRS_CFG_CFAR_SCALE, 0xFFFF1234, 0, 0x1);
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 0xFFFFFFFF, 0, 0x6);
  tb.apb_write(MRS_REG_RING_SIZE, 17, 1);
  tb.apb_write(MRS_REG_RING_SIZE, 3, 1);
  tb.check_registers_against_model({MRS_REG_CFG_BASE + 4 * MRS_CFG_CFAR_SCALE,
                                    MRS_REG_COAL_TIMEOUT, MRS_REG_RING_SIZE, MRS_REG_ID});
  tb.apb_write(MRS_REG_CFG_BASE + 4 * MRS_CFG_CFAR_SCALE, 0x0A00, 0);

  // Table index past the last word, a missing table, and the auto-increment
  tb.apb_write(MRS_REG_TBL_SEL, MRS_TBL_PHASE_STEP, 0);
  tb.apb_write(MRS_REG_TBL_INDEX, 10, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0x123, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0x456, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0x789, 1);
  tb.apb_write(MRS_REG_TBL_SEL, 9, 0);
  tb.apb_write(MRS_REG_TBL_INDEX, 0, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0, 1);
  tb.check_registers_against_model({MRS_REG_TBL_SEL, MRS_REG_TBL_INDEX, MRS_REG_TBL_DATA});
}

// Geometry change with a table-set switch at an odd frame, and refused writes
void test_geometry(Testbench &tb, const Scene &scene) {
  register_checks(tb);
  bring_up(tb, scene, 10);

  // Pending-set writes while armed are refused and change nothing
  std::printf("pending set while armed\n");
  const uint32_t n_loop = tb.apb_read(MRS_REG_CFG_BASE + 4, 0);
  tb.apb_write(MRS_REG_CFG_BASE + 4, n_loop + 1, 1);
  check(tb, tb.apb_read(MRS_REG_CFG_BASE + 4, 0) == n_loop, "N_LOOP unchanged while armed");
  tb.commit(0);
  tb.apb_write(MRS_REG_RING_SIZE, 5, 1);
  tb.apb_write(MRS_REG_RING_BASE_LO, 0x1000, 1);

  // Frames 0 to 2 on set 0, then the second configuration names set 1
  for (uint32_t k = 0; k < 3; k++) stream_frame(tb, scene, k);
  tb.run_until([&] { return mrs_model_frame_count(tb.model()) >= 1; }, 5000000, "frame 0 admitted");
  std::printf("table set 0 in use\n");
  const uint32_t status = tb.apb_read(MRS_REG_STATUS, 0);
  check(tb, status & (1u << 7), "SET0_IN_USE while frame 0 runs");
  tb.write_table(MRS_TBL_RANGE_WINDOW, 0, std::vector<uint32_t>(1, 0x1234), 1);
  tb.write_table(MRS_TBL_CALIBRATION, 0, std::vector<uint32_t>(1, 0x1234), 1);
  std::printf("large table without the hold\n");
  tb.write_table(MRS_TBL_DIRECTION, 0, std::vector<uint32_t>(2, 0), 1);
  tb.write_table(MRS_TBL_PAIR, 0, std::vector<uint32_t>(2, 0), 1);

  // Arm the new geometry once frame 2 is admitted, so frame 3 takes it
  tb.run_until([&] { return mrs_model_frame_count(tb.model()) >= 3; }, 20000000, "frame 2 admitted");
  tb.write_config(scene.configs.at(1));
  tb.commit(0);
  for (uint32_t k = 3; k < scene.frames.size(); k++) stream_frame(tb, scene, k);

  // Coalescing: no RECORDS event below the count without a timeout, then one by
  // the timeout
  wait_frames(tb, 3, 40000000);
  tb.apb_write(MRS_REG_COAL_COUNT, 1000, 0);
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 0, 0);
  tb.apb_write(MRS_REG_IRQ_STATUS, 1u << MRS_IRQ_RECORDS, 0);
  wait_frames(tb, 4, 40000000);
  tb.run(200);
  check(tb, !(tb.apb_read(MRS_REG_IRQ_STATUS, 0) & (1u << MRS_IRQ_RECORDS)),
        "no RECORDS event for a frame below COAL_COUNT without a timeout");
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 100, 0);
  wait_frames(tb, static_cast<uint32_t>(scene.frames.size()), 40000000);
  check(tb, tb.apb_read(MRS_REG_IRQ_STATUS, 0) & (1u << MRS_IRQ_RECORDS),
        "RECORDS event from COAL_TIMEOUT");
  drain_ring(tb);

  // A commit of a bad geometry is refused once the block is idle again
  std::printf("bad geometry commit\n");
  tb.apb_write(MRS_REG_CFG_BASE + 8, 3, 0);
  tb.commit(1);
  check(tb, !(tb.apb_read(MRS_REG_STATUS, 0) & 2), "odd N_SAMP not armed");
  ring_totals(tb);
  quiet_checks(tb);
}

// Aborted frames between good ones
void test_aborts(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  tb.run_until([&] { return tb.stream_idle(); }, 40000000, "stream sent");
  const uint32_t frames = mrs_model_frame_count(tb.model());
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);
  ring_totals(tb);
  check(tb, mrs_model_register(tb.model(), MRS_REG_CNT_ABORTS) >= 3, "model saw the aborts");
  quiet_checks(tb);
}

// Memory errors on every client
void test_errors(Testbench &tb, const Scene &scene) {
  uint32_t cfg[MRS_CFG_WORDS] = {};
  for (const auto &entry : scene.configs.at(0)) cfg[(entry.first - MRS_REG_CFG_BASE) / 4] = entry.second;
  auto base = [&](int lo) { return (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u); };
  const uint64_t rc0 = base(MRS_CFG_RC_BASE0_LO), rc1 = base(MRS_CFG_RC_BASE1_LO);
  const uint64_t dc0 = base(MRS_CFG_DC_BASE0_LO), dc1 = base(MRS_CFG_DC_BASE1_LO);
  const uint32_t snap_range = 5;

  // Snapshots of one range bin in DC[0], one tile of RC[1], some units of DC[1] and RC[0],
  // and two ring slots
  tb.add_region(dc0 + uint64_t(snap_range) * 128 * 768, dc0 + uint64_t(snap_range + 1) * 128 * 768, 1, 2);
  tb.add_region(rc1 + (uint64_t(1) * 12 + 0) * 16384, rc1 + (uint64_t(1) * 12 + 1) * 16384, 1, 3);
  tb.add_region(dc1 + uint64_t(3) * 128 * 768, dc1 + uint64_t(3) * 128 * 768 + 4096, 2, 2);
  tb.add_region(rc0 + (uint64_t(12) * 12 + 1) * 16384 + 512, rc0 + (uint64_t(12) * 12 + 1) * 16384 + 1024,
                2, 3);
  tb.add_region(kRingBase + 3 * 32, kRingBase + 5 * 32, 2, 2);

  bring_up(tb, scene, 4);
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  wait_frames(tb, static_cast<uint32_t>(scene.frames.size()), 40000000);
  drain_ring(tb);
  ring_totals(tb);
  const uint32_t errors = mrs_model_register(tb.model(), MRS_REG_ERR_STATUS);
  check(tb, (errors & 0x1E) == 0x1E,
        "model sees tile, cube, ring and snapshot errors (ERR_STATUS 0x" + std::to_string(errors) + ")");
  quiet_checks(tb);
}

// A small ring and a slow consumer
void test_ring_full(Testbench &tb, const Scene &scene) {
  tb.settings().consumer_interval = 60000;
  tb.settings().consumer_batch = 2;
  bring_up(tb, scene, 4);
  bool full_seen = false;
  uint64_t next_poll = 0;
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  tb.run_until(
      [&] {
        if (!full_seen && tb.now() >= next_poll) {
          next_poll = tb.now() + 256;
          full_seen = tb.apb_read(MRS_REG_STATUS) & (1u << 6);
        }
        return tb.frames_done() >= scene.frames.size();
      },
      40000000, "frames with a full ring");
  tb.settings().consumer_interval = 200;
  tb.settings().consumer_batch = 64;
  drain_ring(tb);
  check(tb, full_seen, "STATUS.RING_FULL seen while the consumer lagged");
  check(tb, tb.apb_read(MRS_REG_IRQ_STATUS, 0) & (1u << MRS_IRQ_RING_FULL), "IRQ_STATUS.RING_FULL set");
  ring_totals(tb);
  quiet_checks(tb);
}

// Short frames back to back with a heavy angle stage
void test_stall(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 12);
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  bool overlap = false;
  uint64_t next_poll = 0;
  tb.run_until(
      [&] {
        if (tb.now() >= next_poll && !overlap) {
          next_poll = tb.now() + 128;
          const uint32_t status = tb.apb_read(MRS_REG_STATUS);
          overlap = (status & (1u << 5)) && (status & (1u << 2));
        }
        return tb.frames_done() >= scene.frames.size();
      },
      40000000, "back-to-back frames");
  drain_ring(tb);
  check(tb, overlap, "a frame was acquired while the angle stage ran");
  const uint32_t stall = tb.apb_read(MRS_REG_CNT_STALL, 0);
  check(tb, stall > 0, "CNT_STALL moved (" + std::to_string(stall) + " cycles)");
  uint32_t requests = 0;
  for (uint32_t k = 0; k < mrs_model_frame_count(tb.model()); k++)
    requests += mrs_model_frame_requests(tb.model(), k);
  check(tb, requests > 0, std::to_string(requests) + " two-target requests");
  ring_totals(tb);
  quiet_checks(tb);
}

// Resets of each domain in mid-traffic, then a good frame
void test_resets(Testbench &tb, const Scene &scene) {
  struct Case {
    const char *name;
    bool block, axi;
    uint32_t delay;
    bool in_angle;
  };
  const Case cases[] = {{"rst_n during acquisition", true, false, 30000},
                        {"axi_rst_n alone during acquisition", false, true, 30000},
                        {"axi_rst_n alone", false, true, 0},
                        {"both resets, ring writes in flight", true, true, 1},
                        {"rst_n during the later stages", true, false, 0},
                        {"rst_n with ring writes in flight", true, false, 1},
                        {"rst_n during an angle stage", true, false, 0, true}};
  bool first = true;
  for (uint32_t index : reset_list) {
    if (index >= sizeof cases / sizeof cases[0]) {
      tb.fail("no reset case " + std::to_string(index));
      continue;
    }
    const Case &item = cases[index];
    std::printf("reset case: %s\n", item.name);

    // The large tables loaded after the previous case's reset are still valid
    bring_up(tb, scene, 8, 0, true, first);
    first = false;
    stream_frame(tb, scene, 0);
    stream_frame(tb, scene, 1);
    if (item.in_angle) {
      tb.run_until([&] { return tb.apb_read(MRS_REG_STATUS) & (1u << 5); }, 20000000,
                   "angle stage running");
      tb.run(std::uniform_int_distribution<uint32_t>(0, 300)(tb.rng()));
      check(tb, tb.apb_read(MRS_REG_STATUS, 0) & (1u << 5), "angle stage still running at the reset");
    } else if (item.delay > 1) {
      tb.run(item.delay);
    } else if (item.delay == 1) {
      const uint32_t done = tb.frames_done();
      tb.run_until([&] { return tb.frames_done() > done; }, 20000000, "a summary");
      tb.run(std::uniform_int_distribution<uint32_t>(0, 300)(tb.rng()));
    } else {
      tb.run_until([&] { return tb.stream_idle(); }, 20000000, "stream sent");
      tb.run(std::uniform_int_distribution<uint32_t>(1000, 40000)(tb.rng()));
    }
    tb.clear_stream();

    // An APB write decided just before the reset is cleared by it, and one whose
    // first access cycle falls in reset lands afterwards
    const bool access_in_reset = index % 2 == 0;
    tb.apb_write_over_reset(MRS_REG_COAL_COUNT, 0x55, 3, item.axi, item.block, access_in_reset);
    const uint32_t coal = tb.apb_read(MRS_REG_COAL_COUNT, 0);
    check(tb, coal == (access_in_reset ? 0x55u : 0u),
          std::string("APB write ") + (access_in_reset ? "waiting in reset lands after it"
                                                       : "decided before reset is cleared") +
              " (COAL_COUNT " + std::to_string(coal) + ")");

    // An APB access and a stream beat presented in the first cycle with both
    // resets high: the read is decided in the first cycle after reset and the
    // beat is taken one cycle later
    tb.run(std::uniform_int_distribution<uint32_t>(0, 20)(tb.rng()));
    tb.reset_block(2, item.axi, true);
    const Beat stray{0x0001000200030004ull, 0x0000, 1};
    const double gap = tb.settings().stream_gap;
    tb.settings().stream_gap = 0;
    tb.queue_beats(std::vector<Beat>(1, stray));
    tb.first_beat_after_reset = 0;
    const uint64_t start = tb.now();
    const uint32_t id = tb.apb_read(MRS_REG_ID, 0);
    tb.settings().stream_gap = gap;
    check(tb, id == kId && tb.now() == start + 3,
          "ID read set up in the first cycle with the resets high completes " +
              std::to_string(tb.now() - start) + " cycles later");
    tb.run_until([&] { return tb.stream_idle(); }, 1000, "stray beat taken");
    check(tb, tb.first_beat_after_reset == start + 2,
          "stream beat presented then is taken " +
              std::to_string(tb.first_beat_after_reset - start) + " cycles later");

    // A good frame afterwards, checked against the model
    const uint32_t done = tb.frames_done();
    bring_up(tb, scene, 8);
    stream_frame(tb, scene, 2);
    wait_frames(tb, done + 1, 20000000);
    drain_ring(tb);
    ring_totals(tb);
    quiet_checks(tb);
  }
}

// BFP frames of several slot counts in turn over random buffers. Each frame
// has its own configuration and tables, loaded into the set that its
// configuration names once the frame before it is done.
void test_bfp_geometry(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    if (k > 0) {
      wait_frames(tb, k, 20000000);
      drain_ring(tb);
      load_small_tables(tb, scene, index, cfg[MRS_CFG_TABLE_SET] & 1);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
    }
    std::printf("frame %u: %s, N_tx %u, N_l %u, N_s %u, N_r %u\n", k,
                (cfg[MRS_CFG_CUBE_FORMAT] & 1) ? "BFP" : "16-bit", cfg[MRS_CFG_N_TX],
                cfg[MRS_CFG_N_LOOP], cfg[MRS_CFG_N_SAMP], cfg[MRS_CFG_N_RANGE]);
    stream_frame(tb, scene, k);
  }
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);

  for (uint32_t k = 0; k < frames; k++) {
    const bool expected = scene_config(scene, scene.frames[k].config)[MRS_CFG_CUBE_FORMAT] & 1;
    const FrameEntries entries = frame_entries(tb, k);
    check(tb, entries.summary && frame_bfp(tb, k) == expected,
          "frame " + std::to_string(k) + " in the " + (expected ? "BFP" : "16-bit") +
              " format, " + std::to_string(entries.records.size()) + " records");
  }
  ring_totals(tb);
  check(tb, tb.records_checked() > 0, "records were produced");
  report_exponents(tb, true);
  quiet_checks(tb);
}

// Frames back to back that change format while the previous frame is in its
// angle stage. The configuration of frame k is committed after the block has
// admitted frame k - 1 and before the frame start of k is accepted.
void test_bfp_switch(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, 12);
  for (uint32_t k = 0; k < frames; k++) stream_frame(tb, scene, k);
  uint32_t committed = scene.frames[0].config, next = 1;
  bool with_acquisition = false, with_doppler = false;
  uint64_t next_poll = 0;
  tb.run_until(
      [&] {
        if (next < frames && mrs_model_frame_count(tb.model()) > next) {
          tb.fail("frame " + std::to_string(next) + " started before its configuration was committed");
          next++;
        } else if (next < frames && mrs_model_frame_count(tb.model()) == next &&
                   tb.apb_read(MRS_REG_FRAME_NEXT) >= next && !(tb.apb_read(MRS_REG_STATUS) & 2)) {
          const uint32_t index = scene.frames[next].config;
          if (index != committed) {
            std::printf("configuration %u committed for frame %u\n", index, next);
            tb.write_config(scene.configs.at(index));
            tb.commit(0);
            committed = index;
          }
          next++;
        }

        // Angle stage of one slot while the other slot acquires or runs Doppler
        // in the other format
        if (tb.now() >= next_poll) {
          next_poll = tb.now() + 64;
          const uint32_t before = tb.apb_read(MRS_REG_FRAME_NEXT);
          const uint32_t status = tb.apb_read(MRS_REG_STATUS);
          const uint32_t after = tb.apb_read(MRS_REG_FRAME_NEXT);
          if (before == after && before >= 2) {
            const uint32_t newest = before - 1;
            for (uint32_t angle = 0; angle < 2; angle++) {
              const uint32_t other = 1 - angle;
              if (((status >> (20 + 2 * angle)) & 3) != 3) continue;
              const uint32_t angle_frame = (newest & 1) == angle ? newest : newest - 1;
              const uint32_t other_frame = (newest & 1) == other ? newest : newest - 1;
              if (frame_bfp(tb, angle_frame) == frame_bfp(tb, other_frame)) continue;
              const uint32_t rc_owner = (status >> (16 + 2 * other)) & 3;
              const uint32_t dc_owner = (status >> (20 + 2 * other)) & 3;
              if (rc_owner == 1 && !with_acquisition)
                std::printf("  frame %u acquires while frame %u in the other format is in its angle stage\n",
                            other_frame, angle_frame);
              if ((rc_owner == 2 || dc_owner == 2) && !with_doppler)
                std::printf("  frame %u in Doppler while frame %u in the other format is in its angle stage\n",
                            other_frame, angle_frame);
              with_acquisition = with_acquisition || rc_owner == 1;
              with_doppler = with_doppler || rc_owner == 2 || dc_owner == 2;
            }
          }
        }
        return tb.frames_done() >= frames;
      },
      40000000, "back-to-back frames");
  drain_ring(tb);

  std::string formats;
  bool as_scene = true;
  for (uint32_t k = 0; k < frames; k++) {
    const bool expected = scene_config(scene, scene.frames[k].config)[MRS_CFG_CUBE_FORMAT] & 1;
    as_scene = as_scene && frame_bfp(tb, k) == expected;
    formats += std::string(k ? ", " : "") + (frame_bfp(tb, k) ? "BFP" : "16-bit");
  }
  check(tb, as_scene, "frame formats " + formats);
  check(tb, with_acquisition, "an angle stage overlapped the acquisition of a frame in the other format");
  check(tb, with_doppler, "an angle stage overlapped the Doppler stage of a frame in the other format");
  ring_totals(tb);
  check(tb, tb.records_checked() > 0, "records were produced");
  report_exponents(tb, false);
  quiet_checks(tb);
}

// Read errors and format errors of BFP frames, one kind per frame, then a clean
// frame. Frames run one at a time, so each frame's ranges and configuration are
// set up while the block is idle.
void test_bfp_errors(Testbench &tb, const Scene &scene) {
  const auto cfg = scene_config(scene, 0);
  const uint64_t rc0 = cfg_base(cfg, MRS_CFG_RC_BASE0_LO);
  const uint64_t dc1 = cfg_base(cfg, MRS_CFG_DC_BASE1_LO);
  const uint64_t range_bytes = 128 * 384;
  auto tile = [&](uint32_t b, uint32_t p) { return rc0 + (uint64_t(b) * 6 + p) * 16384; };

  struct Case {
    const char *name;
    uint32_t err_bits;        // ERR_STATUS bits that must be set
    uint32_t summary_flags;   // summary flags 1, 7 and 8 as expected
    uint32_t record_flags;    // record flags that every record carries
    std::vector<uint32_t> snap_ranges;  // range bins whose snapshots fail
    bool snap_format;         // the failed snapshots are format errors
  };
  const Case cases[] = {
      {"tile read answered with SLVERR", 1u << MRS_ERR_TILE_READ, 0x002, 1u << 5, {}, false},
      {"snapshot read answered with SLVERR", 1u << MRS_ERR_SNAP_READ, 0x080, 0, {5}, false},
      {"tile with exponents above 9 in two of its bursts",
       (1u << MRS_ERR_TILE_READ) | (1u << MRS_ERR_FORMAT), 0x102, 1u << 5, {}, false},
      {"snapshots with exponents above 9", (1u << MRS_ERR_SNAP_READ) | (1u << MRS_ERR_FORMAT),
       0x180, 0, {9, 13}, true},
      {"no error", 0, 0, 0, {}, false}};
  const uint32_t count = std::min<uint32_t>(5, static_cast<uint32_t>(scene.frames.size()));
  bring_up(tb, scene, 10);
  uint32_t committed = 0;

  for (uint32_t k = 0; k < count; k++) {
    const Case &item = cases[k];
    std::printf("frame %u: %s\n", k, item.name);

    // Set up this frame's ranges
    tb.clear_error_regions();
    if (k == 0) tb.add_region(tile(1, 0), tile(1, 0) + 16384, 1, 2);
    if (k == 1) tb.add_region(dc1 + 5 * range_bytes, dc1 + 6 * range_bytes, 1, 2);
    if (k == 2) {
      const uint64_t early = tile(2, 1) + 3 * 128 + 32, late = tile(2, 1) + 32 * 128 + 64;
      tb.add_corrupt_range(early, early + 32);
      tb.add_corrupt_range(late, late + 32);
    }
    if (k == 3) {
      // Every block at range 9, and only the block of slot 5 at range 13
      tb.add_corrupt_range(dc1 + 9 * range_bytes, dc1 + 10 * range_bytes);
      for (uint64_t d = 0; d < 128; d++) {
        const uint64_t block = dc1 + 13 * range_bytes + d * 384 + 128 + 32;
        tb.add_corrupt_range(block, block + 32);
      }
    }

    if (scene.frames[k].config != committed) {
      committed = scene.frames[k].config;
      tb.write_config(scene.configs.at(committed));
      tb.commit(0);
    }

    const uint32_t snap_before = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS);
    const uint32_t format_before = tb.apb_read_checked(MRS_REG_CNT_FORMAT_ERRORS);
    stream_frame(tb, scene, k);
    wait_frames(tb, k + 1, 20000000);
    drain_ring(tb);

    // Registers against the model and the specification
    const uint32_t err = tb.apb_read_checked(MRS_REG_ERR_STATUS);
    const uint32_t watched = (1u << MRS_ERR_TILE_READ) | (1u << MRS_ERR_SNAP_READ) |
                             (1u << MRS_ERR_FORMAT);
    char text[160];
    std::snprintf(text, sizeof text, "ERR_STATUS 0x%03x, tile, snapshot and format bits 0x%03x", err,
                  item.err_bits);
    check(tb, (err & watched) == item.err_bits, text);
    tb.apb_write(MRS_REG_ERR_STATUS, err, 0);
    const uint32_t snap_errors = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS) - snap_before;
    const uint32_t format_errors = tb.apb_read_checked(MRS_REG_CNT_FORMAT_ERRORS) - format_before;

    // Flags of the records and of the summary
    const FrameEntries entries = frame_entries(tb, k);
    uint32_t flagged = 0, format_flagged = 0, stray = 0, missing = 0;
    std::map<uint32_t, uint32_t> at_range;
    for (const auto &words : entries.records) {
      const uint32_t flags = record_flags(words);
      const bool read_error = flags & 2, format_error = flags & 0x40;
      const bool failing = std::count(item.snap_ranges.begin(), item.snap_ranges.end(),
                                      record_range(words)) > 0;
      flagged += read_error;
      format_flagged += format_error;
      if ((flags & item.record_flags) != item.record_flags) missing++;
      if ((flags & 0x20) && !(item.record_flags & 0x20)) stray++;
      if (failing) {
        at_range[record_range(words)]++;
        if (!read_error || format_error != item.snap_format) missing++;
      } else if (read_error || format_error) {
        stray++;
      }
    }
    std::printf("  %zu records, %u with a snapshot read error, %u with a format error; "
                "summary flags 0x%03x\n",
                entries.records.size(), flagged, format_flagged, entries.summary_flags);
    check(tb, entries.summary, "frame completed with a summary");
    check(tb, !entries.records.empty(), "records were produced");
    check(tb, missing == 0 && stray == 0,
          "record flags as the case sets them (" + std::to_string(missing) + " missing, " +
              std::to_string(stray) + " unexpected)");
    check(tb, (entries.summary_flags & 0x182) == item.summary_flags,
          "summary tile, snapshot and format flags");
    for (uint32_t range : item.snap_ranges)
      check(tb, at_range[range] > 0, std::to_string(at_range[range]) + " records at range " +
                                         std::to_string(range) + " with a failed snapshot");
    check(tb, snap_errors == flagged,
          "CNT_SNAP_ERRORS counted " + std::to_string(snap_errors) + " failed snapshots");
    const uint32_t expected_format = k == 2 ? 1 : format_flagged;
    check(tb, format_errors == expected_format,
          "CNT_FORMAT_ERRORS counted " + std::to_string(format_errors) + " transfers, expected " +
              std::to_string(expected_format));
  }
  tb.clear_error_regions();
  ring_totals(tb);
  quiet_checks(tb);
}

// The stream runs through a reset and software configures late
void test_late_config(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 8);
  stream_frame(tb, scene, 0);
  tb.run(20000);
  tb.reset_block(2, false, true);
  stream_frame(tb, scene, 1);
  const uint64_t writes = tb.memory_writes_after_reset;
  tb.run(40000);
  check(tb, tb.memory_writes_after_reset == writes, "no memory write before the first commit");
  const uint32_t discarded = tb.apb_read(MRS_REG_CNT_DISCARD, 0);
  check(tb, discarded > 0, std::to_string(discarded) + " beats discarded before the commit");

  // Commit while the rest of a frame is still arriving, then a whole frame
  const uint32_t done = tb.frames_done();
  bring_up(tb, scene, 8);
  stream_frame(tb, scene, 2);
  tb.run_until([&] { return tb.stream_idle(); }, 20000000, "stream sent");
  const uint32_t frames = mrs_model_frame_count(tb.model());
  check(tb, frames >= 1, std::to_string(frames) + " frames admitted after the commit");
  wait_frames(tb, done + frames, 20000000);
  drain_ring(tb);
  ring_totals(tb);
  check(tb, mrs_model_entry_count(tb.model()) > 0, "ring entries after the late commit");
  quiet_checks(tb);
}

// DDM register fields, and commits of DDM geometry outside the limits, which
// are refused and arm nothing
void ddm_register_checks(Testbench &tb) {
  std::printf("DDM registers and commits of bad DDM geometry\n");
  const uint32_t n_tx = MRS_REG_CFG_BASE + 4 * MRS_CFG_N_TX;
  const uint32_t mode = MRS_REG_CFG_BASE + 4 * MRS_CFG_MIMO_MODE;
  const uint32_t n_ddm = MRS_REG_CFG_BASE + 4 * MRS_CFG_N_DDM;
  const uint32_t weak = MRS_REG_CFG_BASE + 4 * MRS_CFG_DDM_WEAK;
  tb.check_registers_against_model({mode, n_ddm, weak});
  check(tb, tb.apb_read(mode, 0) == 0 && tb.apb_read(n_ddm, 0) == 1 && tb.apb_read(weak, 0) == 0x400,
        "MIMO_MODE, N_DDM and DDM_WEAK reset to 0, 1 and 0x400");

  // Write every bit, and one byte of DDM_WEAK
  tb.apb_write(mode, 0xFFFFFFFF, 0);
  tb.apb_write(n_ddm, 0xFFFFFFFF, 0);
  tb.apb_write(weak, 0xFFFF1234, 0, 0x1);
  tb.check_registers_against_model({mode, n_ddm, weak});
  check(tb, tb.apb_read(mode, 0) == 1 && tb.apb_read(n_ddm, 0) == 0xF && tb.apb_read(weak, 0) == 0x434,
        "MIMO_MODE bit 0, N_DDM bits 3:0 and one strobed byte of DDM_WEAK kept");

  struct Bad {
    uint32_t m, n;
  };
  for (const Bad &bad : {Bad{1, 1}, Bad{2, 2}, Bad{4, 0}, Bad{4, 4}, Bad{12, 12}, Bad{12, 15}}) {
    tb.apb_write(n_tx, bad.m, 0);
    tb.apb_write(n_ddm, bad.n, 0);
    tb.commit(1);
    check(tb, !(tb.apb_read(MRS_REG_STATUS, 0) & 2),
          "DDM commit with M " + std::to_string(bad.m) + " and N_ddm " + std::to_string(bad.n) +
              " refused, nothing armed");
  }
  tb.apb_write(n_tx, 12, 0);
  tb.apb_write(mode, 0, 0);
  tb.apb_write(n_ddm, 1, 0);
  tb.apb_write(weak, 0x400, 0);
}

// Frames of several DDM geometries in turn, in both formats, over random
// buffers. Each frame has its own configuration and tables, loaded once the
// frame before it is done.
void test_ddm_geometry(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  ddm_register_checks(tb);
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    if (k > 0) {
      wait_frames(tb, k, 20000000);
      drain_ring(tb);
      load_small_tables(tb, scene, index, cfg[MRS_CFG_TABLE_SET] & 1);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
    }
    std::printf("frame %u: %s %s, M %u, N_ddm %u, N_l %u, N_s %u, N_r %u\n", k,
                (cfg[MRS_CFG_MIMO_MODE] & 1) ? "DDM" : "TDM",
                (cfg[MRS_CFG_CUBE_FORMAT] & 1) ? "BFP" : "16-bit", cfg[MRS_CFG_N_TX],
                cfg[MRS_CFG_N_DDM], cfg[MRS_CFG_N_LOOP], cfg[MRS_CFG_N_SAMP], cfg[MRS_CFG_N_RANGE]);
    stream_frame(tb, scene, k);
  }
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);

  DdmTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const auto cfg = scene_config(scene, scene.frames[k].config);
    const bool ddm = cfg[MRS_CFG_MIMO_MODE] & 1, bfp = cfg[MRS_CFG_CUBE_FORMAT] & 1;
    const FrameEntries entries = frame_entries(tb, k);
    check(tb, frame_ddm(tb, k) == ddm && frame_bfp(tb, k) == bfp && !entries.records.empty(),
          "frame " + std::to_string(k) + " in " + (ddm ? "DDM" : "TDM") + " and the " +
              (bfp ? "BFP" : "16-bit") + " format, " + std::to_string(entries.records.size()) +
              " records");
    const DdmTally tally = check_mode_fields(tb, k);
    std::printf("  frame %u: exponents %d to %d, %u rotations that wrap, %u weak\n", k,
                tally.exponent_low, tally.exponent_high, tally.wraps, tally.weak);
    total.add(tally);
  }
  ring_totals(tb);
  report_tally(total);
  check(tb, total.scaled > 0,
        std::to_string(total.scaled) + " DDM records with a nonzero exponent, whose beam SNR "
        "and residual test carry it, matched the model");
  check(tb, total.wraps > 0, std::to_string(total.wraps) + " DDM records with a rotation that wraps");
  quiet_checks(tb);

  // N_DDM is not checked in a TDM commit
  std::printf("TDM commit with N_DDM of 0\n");
  tb.apb_write(MRS_REG_CFG_BASE + 4 * MRS_CFG_MIMO_MODE, 0, 0);
  tb.apb_write(MRS_REG_CFG_BASE + 4 * MRS_CFG_N_DDM, 0, 0);
  tb.commit(0);
  check(tb, tb.apb_read(MRS_REG_STATUS, 0) & 2, "TDM commit with N_DDM of 0 armed the set");
}

// Overlap of an angle stage with the acquisition or Doppler stage of a frame in
// the other mode, seen through STATUS. The mode is DDM unless another is given.
// Index [angle frame in the mode][stage of the other frame is Doppler].
struct ModeOverlap {
  bool seen[2][2] = {};
  bool (*mode)(Testbench &, uint32_t) = frame_ddm;
  const char *names[2] = {"TDM", "DDM"};

  void poll(Testbench &tb) {
    const uint32_t before = tb.apb_read(MRS_REG_FRAME_NEXT);
    const uint32_t status = tb.apb_read(MRS_REG_STATUS);
    const uint32_t after = tb.apb_read(MRS_REG_FRAME_NEXT);
    if (before != after || before < 2) return;
    const uint32_t newest = before - 1;
    for (uint32_t angle = 0; angle < 2; angle++) {
      const uint32_t other = 1 - angle;
      if (((status >> (20 + 2 * angle)) & 3) != 3) continue;
      const uint32_t angle_frame = (newest & 1) == angle ? newest : newest - 1;
      const uint32_t other_frame = (newest & 1) == other ? newest : newest - 1;
      const bool angle_ddm = mode(tb, angle_frame);
      if (angle_ddm == mode(tb, other_frame)) continue;
      const uint32_t rc_owner = (status >> (16 + 2 * other)) & 3;
      const uint32_t dc_owner = (status >> (20 + 2 * other)) & 3;
      const bool stages[2] = {rc_owner == 1, rc_owner == 2 || dc_owner == 2};
      for (int doppler = 0; doppler < 2; doppler++) {
        if (!stages[doppler] || seen[angle_ddm][doppler]) continue;
        seen[angle_ddm][doppler] = true;
        std::printf("  frame %u (%s) %s while frame %u (%s) is in its angle stage\n", other_frame,
                    names[!angle_ddm], doppler ? "in Doppler" : "acquires", angle_frame,
                    names[angle_ddm]);
      }
    }
  }
};

// Frames back to back, each configuration committed after the block has
// admitted the frame before it and before its own frame start arrives
void run_back_to_back(Testbench &tb, const Scene &scene, ModeOverlap &overlap) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, 12);
  for (uint32_t k = 0; k < frames; k++) stream_frame(tb, scene, k);
  uint32_t committed = scene.frames[0].config, next = 1;
  uint64_t next_poll = 0;
  tb.run_until(
      [&] {
        if (next < frames && mrs_model_frame_count(tb.model()) > next) {
          tb.fail("frame " + std::to_string(next) + " started before its configuration was committed");
          next++;
        } else if (next < frames && mrs_model_frame_count(tb.model()) == next &&
                   tb.apb_read(MRS_REG_FRAME_NEXT) >= next && !(tb.apb_read(MRS_REG_STATUS) & 2)) {
          const uint32_t index = scene.frames[next].config;
          if (index != committed) {
            std::printf("configuration %u committed for frame %u\n", index, next);
            tb.write_config(scene.configs.at(index));
            tb.commit(0);
            committed = index;
          }
          next++;
        }
        if (tb.now() >= next_poll) {
          next_poll = tb.now() + 64;
          overlap.poll(tb);
        }
        return tb.frames_done() >= frames;
      },
      40000000, "back-to-back frames");
  drain_ring(tb);
}

// TDM and DDM frames back to back in both orders and both formats
void test_ddm_switch(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  ModeOverlap overlap;
  run_back_to_back(tb, scene, overlap);

  std::string modes;
  bool as_scene = true;
  DdmTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const auto cfg = scene_config(scene, scene.frames[k].config);
    as_scene = as_scene && frame_ddm(tb, k) == bool(cfg[MRS_CFG_MIMO_MODE] & 1) &&
               frame_bfp(tb, k) == bool(cfg[MRS_CFG_CUBE_FORMAT] & 1);
    modes += std::string(k ? ", " : "") + (frame_ddm(tb, k) ? "DDM " : "TDM ") +
             (frame_bfp(tb, k) ? "BFP" : "16-bit");
    total.add(check_mode_fields(tb, k));
  }
  check(tb, as_scene, "frame modes and formats " + modes);
  check(tb, overlap.seen[0][0], "a TDM angle stage overlapped the acquisition of a DDM frame");
  check(tb, overlap.seen[0][1], "a TDM angle stage overlapped the Doppler stage of a DDM frame");
  check(tb, overlap.seen[1][0], "a DDM angle stage overlapped the acquisition of a TDM frame");
  check(tb, overlap.seen[1][1], "a DDM angle stage overlapped the Doppler stage of a TDM frame");
  ring_totals(tb);
  report_tally(total);
  check(tb, total.records > 0, "DDM records were produced");
  quiet_checks(tb);
}

// Read errors of DDM frames, one kind per frame, snapshots of zeros and a
// clean frame. Frames run one at a time, each with its own configuration and
// tables, and each frame's ranges are set up while the block is idle.
void test_ddm_errors(Testbench &tb, const Scene &scene) {
  enum class Fault { slverr, format, tile, zeros, none };
  struct Case {
    const char *name;
    Fault fault;
    uint32_t err_bits;                 // ERR_STATUS bits that must be set
    uint32_t summary_flags;            // summary flags 1, 7 and 8 as expected
    uint32_t record_flags;             // record flags that every record carries
    std::vector<uint32_t> ranges;      // range bins whose snapshots fail or are zero
  };
  const Case cases[] = {
      {"snapshot reads answered with SLVERR", Fault::slverr, 1u << MRS_ERR_SNAP_READ, 0x080, 0,
       {5}},
      {"snapshots with exponents above 9 in every block or in one", Fault::format,
       (1u << MRS_ERR_SNAP_READ) | (1u << MRS_ERR_FORMAT), 0x180, 0, {9, 13}},
      {"tile read answered with SLVERR", Fault::tile, 1u << MRS_ERR_TILE_READ, 0x002, 1u << 5, {}},
      {"snapshots of zeros", Fault::zeros, 0, 0, 0, {9}},
      {"no error", Fault::none, 0, 0, 0, {}}};
  const uint32_t count = std::min<uint32_t>(5, static_cast<uint32_t>(scene.frames.size()));
  bring_up(tb, scene, 10);
  DdmTally total;

  for (uint32_t k = 0; k < count; k++) {
    const Case &item = cases[k];
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    const bool bfp = cfg[MRS_CFG_CUBE_FORMAT] & 1;
    const uint32_t slot = k & 1;
    const uint64_t rc = cfg_base(cfg, slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
    const uint64_t dc = cfg_base(cfg, slot ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
    const uint64_t range_bytes = bfp ? 128 * 384 : 128 * 768;
    std::printf("frame %u: %s; DDM %s, M %u, N_ddm %u\n", k, item.name, bfp ? "BFP" : "16-bit",
                cfg[MRS_CFG_N_TX], cfg[MRS_CFG_N_DDM]);

    // Set up this frame's ranges
    tb.clear_error_regions();
    for (size_t n = 0; n < item.ranges.size(); n++) {
      const uint64_t lo = dc + uint64_t(item.ranges[n]) * range_bytes;
      if (item.fault == Fault::slverr) tb.add_region(lo, lo + range_bytes, 1, 2);
      if (item.fault == Fault::format && n == 0) tb.add_corrupt_range(lo, lo + range_bytes);
      if (item.fault == Fault::format && n > 0) {
        // Only the block of slot 5, the second of the second group
        for (uint64_t d = 0; d < 128; d++) {
          const uint64_t block = lo + d * 384 + 128 + 32;
          tb.add_corrupt_range(block, block + 32);
        }
      }
      if (item.fault == Fault::zeros) {
        // Zero the bin in both memories and drop the frame's writes to it
        const std::vector<uint8_t> zeros(range_bytes, 0);
        tb.memory().write(lo, zeros.data(), range_bytes);
        mrs_model_mem_write(tb.model(), lo, zeros.data(), range_bytes);
        tb.add_region(lo, lo + range_bytes, 4);
      }
    }
    if (item.fault == Fault::tile) {
      const uint64_t tile = rc + uint64_t(bfp ? 6 : 12) * 16384;
      tb.add_region(tile, tile + 16384, 1, 2);
    }

    // Configuration and tables of the frame
    if (k > 0) {
      load_small_tables(tb, scene, index, cfg[MRS_CFG_TABLE_SET] & 1);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
    }

    const uint32_t snap_before = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS);
    const uint32_t format_before = tb.apb_read_checked(MRS_REG_CNT_FORMAT_ERRORS);
    stream_frame(tb, scene, k);
    wait_frames(tb, k + 1, 20000000);
    drain_ring(tb);

    // Registers against the model and the specification
    const uint32_t err = tb.apb_read_checked(MRS_REG_ERR_STATUS);
    const uint32_t watched = (1u << MRS_ERR_TILE_READ) | (1u << MRS_ERR_SNAP_READ) |
                             (1u << MRS_ERR_FORMAT);
    char text[160];
    std::snprintf(text, sizeof text, "ERR_STATUS 0x%03x, tile, snapshot and format bits 0x%03x",
                  err, item.err_bits);
    check(tb, (err & watched) == item.err_bits, text);
    tb.apb_write(MRS_REG_ERR_STATUS, err, 0);
    const uint32_t snap_errors = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS) - snap_before;
    const uint32_t format_errors = tb.apb_read_checked(MRS_REG_CNT_FORMAT_ERRORS) - format_before;

    // Flags and DDM fields of the records, and the summary flags
    const FrameEntries entries = frame_entries(tb, k);
    const bool snap_fails = item.fault == Fault::slverr || item.fault == Fault::format;
    uint32_t flagged = 0, format_flagged = 0, stray = 0, missing = 0;
    std::map<uint32_t, uint32_t> at_range;
    for (const auto &words : entries.records) {
      const uint32_t flags = record_flags(words);
      const bool read_error = flags & 2, format_error = flags & 0x40;
      const bool in_fault = std::count(item.ranges.begin(), item.ranges.end(), record_range(words)) > 0;
      const DdmFields fields = record_ddm(words);
      flagged += read_error;
      format_flagged += format_error;
      if (in_fault) at_range[record_range(words)]++;
      if ((flags & item.record_flags) != item.record_flags) missing++;
      if ((flags & 0x20) && !(item.record_flags & 0x20)) stray++;
      if (in_fault && snap_fails) {
        if (!read_error || format_error != (item.fault == Fault::format)) missing++;
      } else if (read_error || format_error) {
        stray++;
      }
      if (in_fault && item.fault == Fault::zeros &&
          (fields.exponent != -16 || !fields.weak || fields.rotation != 0)) {
        missing++;
      }
    }
    std::printf("  %zu records, %u with a snapshot read error, %u with a format error; "
                "summary flags 0x%03x\n",
                entries.records.size(), flagged, format_flagged, entries.summary_flags);
    check(tb, entries.summary, "frame completed with a summary");
    check(tb, !entries.records.empty(), "records were produced");
    for (uint32_t range : item.ranges)
      check(tb, at_range[range] > 0, std::to_string(at_range[range]) + " records at range " +
                                         std::to_string(range) + " with the fault");
    check(tb, missing == 0 && stray == 0,
          "record flags and fields as the case sets them (" + std::to_string(missing) +
              " missing, " + std::to_string(stray) + " unexpected)");
    check(tb, (entries.summary_flags & 0x182) == item.summary_flags,
          "summary tile, snapshot and format flags");
    check(tb, snap_errors == flagged,
          "CNT_SNAP_ERRORS counted " + std::to_string(snap_errors) + " failed snapshots");
    check(tb, format_errors == format_flagged,
          "CNT_FORMAT_ERRORS counted " + std::to_string(format_errors) + " transfers, expected " +
              std::to_string(format_flagged));
    total.add(check_mode_fields(tb, k));
  }
  tb.clear_error_regions();
  ring_totals(tb);
  report_tally(total);
  quiet_checks(tb);
}

// A commit decided while a frame start waits for its slot goes to that frame.
// Frames 0 and 1 run on the first configuration with a heavy angle stage, so
// the frame start of frame 2 waits until frame 0 is done. The second
// configuration changes the mode and is committed while it waits.
void test_ddm_late_commit(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, 12);
  for (uint32_t k = 0; k < frames; k++) stream_frame(tb, scene, k);

  // Write the second configuration once frame 0 has taken the first
  tb.run_until([&] { return tb.apb_read(MRS_REG_FRAME_NEXT) >= 1; }, 5000000, "frame 0 admitted");
  check(tb, !(tb.apb_read(MRS_REG_STATUS, 0) & 2), "set no longer armed after frame 0");
  tb.write_config(scene.configs.at(1));

  // Wait until frame 2 has waited for its slot for a while
  uint32_t stall_start = 0, stall = 0, frame_next = 0;
  bool counting = false;
  uint64_t next_poll = 0;
  tb.run_until(
      [&] {
        if (tb.now() < next_poll) return false;
        next_poll = tb.now() + 32;
        frame_next = tb.apb_read(MRS_REG_FRAME_NEXT);
        stall = tb.apb_read(MRS_REG_CNT_STALL);
        if (frame_next == 2 && !counting) {
          counting = true;
          stall_start = stall;
        }
        return frame_next > 2 || (counting && stall - stall_start >= 200);
      },
      20000000, "frame 2 waiting for its slot");
  std::printf("frame 2 waits: FRAME_NEXT %u, CNT_STALL %u, %u cycles since frame 1 was admitted\n",
              frame_next, stall, stall - stall_start);

  // Commit and check that no frame was admitted across it
  const uint32_t before = tb.apb_read(MRS_REG_FRAME_NEXT, 0);
  const uint32_t model_before = mrs_model_frame_count(tb.model());
  tb.commit(0);
  const uint32_t after = tb.apb_read(MRS_REG_FRAME_NEXT, 0);
  const uint32_t model_after = mrs_model_frame_count(tb.model());
  const uint32_t stall_after = tb.apb_read(MRS_REG_CNT_STALL, 0);
  check(tb, before == 2 && after == 2 && stall_after > stall,
        "commit decided while frame 2 waits (FRAME_NEXT " + std::to_string(before) + " before, " +
            std::to_string(after) + " after, CNT_STALL still moving)");
  check(tb, model_before == 2 && model_after == 2,
        "the model holds frame 2 waiting across the commit (" + std::to_string(model_before) +
            " and " + std::to_string(model_after) + " frames admitted)");

  wait_frames(tb, frames, 40000000);
  drain_ring(tb);
  std::string modes;
  bool as_scene = true;
  DdmTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const bool expected = scene_config(scene, scene.frames[k].config)[MRS_CFG_MIMO_MODE] & 1;
    as_scene = as_scene && frame_ddm(tb, k) == expected;
    modes += std::string(k ? ", " : "") + (frame_ddm(tb, k) ? "DDM" : "TDM");
    total.add(check_mode_fields(tb, k));
  }
  check(tb, as_scene, "frame modes " + modes + ", the waiting frame in the committed mode");
  ring_totals(tb);
  report_tally(total);
  check(tb, total.records > 0, "DDM records were produced");
  quiet_checks(tb);
}

// Elevation singles, edges and pairs (a bridge and a mirror image) in TDM,
// BFP and DDM frames over random buffers. Each frame has its own
// configuration and tables, loaded once the frame before it is done.
void test_dmle_frames(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    if (k > 0) {
      wait_frames(tb, k, 20000000);
      drain_ring(tb);
      load_small_tables(tb, scene, cfg[MRS_CFG_TABLE_SET] & 1, cfg[MRS_CFG_TABLE_SET] & 1);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
    }
    std::printf("frame %u: %s %s, elevation DML %s with %u elements\n", k,
                (cfg[MRS_CFG_MIMO_MODE] & 1) ? "DDM" : "TDM",
                (cfg[MRS_CFG_CUBE_FORMAT] & 1) ? "BFP" : "16-bit",
                (cfg[MRS_CFG_DMLE_CTRL] & 1) ? "on" : "off", (cfg[MRS_CFG_DMLE_CTRL] >> 8) & 0xF);
    stream_frame(tb, scene, k);
  }
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);

  ElevationTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const auto cfg = scene_config(scene, scene.frames[k].config);
    const bool ddm = cfg[MRS_CFG_MIMO_MODE] & 1, bfp = cfg[MRS_CFG_CUBE_FORMAT] & 1;
    check(tb, frame_ddm(tb, k) == ddm && frame_bfp(tb, k) == bfp && frame_dmle(tb, k),
          "frame " + std::to_string(k) + " in " + (ddm ? "DDM" : "TDM") + " and the " +
              (bfp ? "BFP" : "16-bit") + " format with elevation DML on");
    check_mode_fields(tb, k);
    const ElevationTally tally = check_elevation_fields(tb, k);
    std::printf("  frame %u: %u single targets, %u at an edge, %u pairs\n", k, tally.singles,
                tally.edges, tally.pairs);
    print_elevation_pairs(tb, k);
    check(tb, tally.singles > 0 && tally.pairs >= 2,
          "frame " + std::to_string(k) + " has single targets and at least two elevation pairs");
    total.add(tally);
  }
  ring_totals(tb);
  report_elevation(total);
  check(tb, total.edges > 0, std::to_string(total.edges) + " single targets at a grid edge");
  quiet_checks(tb);
}

// Elevation DML switched on, off and on again from frame to frame, with the
// angle stage of a frame in one setting overlapping the acquisition and the
// Doppler stage of the next in the other setting
void test_dmle_switch(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  ModeOverlap overlap;
  overlap.mode = frame_dmle;
  overlap.names[0] = "elevation DML off";
  overlap.names[1] = "elevation DML on";
  run_back_to_back(tb, scene, overlap);

  std::string settings;
  bool as_scene = true;
  ElevationTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const auto cfg = scene_config(scene, scene.frames[k].config);
    as_scene = as_scene && frame_dmle(tb, k) == bool(cfg[MRS_CFG_DMLE_CTRL] & 1) &&
               frame_bfp(tb, k) == bool(cfg[MRS_CFG_CUBE_FORMAT] & 1);
    settings += std::string(k ? ", " : "") + (frame_dmle(tb, k) ? "on " : "off ") +
                (frame_bfp(tb, k) ? "BFP" : "16-bit");
    total.add(check_elevation_fields(tb, k));
  }
  check(tb, as_scene, "frame settings " + settings);
  check(tb, overlap.seen[1][0], "an angle stage with elevation DML on overlapped the acquisition of a frame with it off");
  check(tb, overlap.seen[0][0], "an angle stage with elevation DML off overlapped the acquisition of a frame with it on");
  check(tb, overlap.seen[1][1], "an angle stage with elevation DML on overlapped the Doppler stage of a frame with it off");
  check(tb, overlap.seen[0][1], "an angle stage with elevation DML off overlapped the Doppler stage of a frame with it on");
  ring_totals(tb);
  report_elevation(total);
  check(tb, total.singles > 0 && total.pairs > 0, "single targets and pairs in elevation");
  quiet_checks(tb);
}

// Snapshot faults in frames with elevation DML on, one kind per frame. The
// failed snapshots sit between targets whose snapshots are read, so a skipped
// detection comes right after a computed one and is followed by another. Frames
// run one at a time, each with its own configuration and tables.
void test_dmle_errors(Testbench &tb, const Scene &scene) {
  struct Case {
    const char *name;
    bool format;                   // exponent above 9 rather than SLVERR
    std::vector<uint32_t> ranges;  // range bins whose snapshots fail
  };
  const Case cases[] = {{"snapshot reads answered with SLVERR", false, {9}},
                        {"snapshots with exponents above 9", true, {13}},
                        {"snapshot reads answered with SLVERR", false, {9}}};
  const uint32_t count = std::min<uint32_t>(3, static_cast<uint32_t>(scene.frames.size()));
  bring_up(tb, scene, 10);
  ElevationTally total;

  for (uint32_t k = 0; k < count; k++) {
    const Case &item = cases[k];
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    const bool bfp = cfg[MRS_CFG_CUBE_FORMAT] & 1;
    const uint64_t dc = cfg_base(cfg, (k & 1) ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
    const uint64_t range_bytes = bfp ? 128 * 384 : 128 * 768;
    std::printf("frame %u: %s; %s %s\n", k, item.name, (cfg[MRS_CFG_MIMO_MODE] & 1) ? "DDM" : "TDM",
                bfp ? "BFP" : "16-bit");

    // Set up this frame's ranges, then its configuration and tables
    tb.clear_error_regions();
    for (uint32_t range : item.ranges) {
      const uint64_t lo = dc + uint64_t(range) * range_bytes;
      if (item.format)
        tb.add_corrupt_range(lo, lo + range_bytes);
      else
        tb.add_region(lo, lo + range_bytes, 1, 2);
    }
    if (k > 0) {
      load_small_tables(tb, scene, cfg[MRS_CFG_TABLE_SET] & 1, cfg[MRS_CFG_TABLE_SET] & 1);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
    }
    const uint32_t snap_before = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS);
    stream_frame(tb, scene, k);
    wait_frames(tb, k + 1, 20000000);
    drain_ring(tb);

    // Error status, counter and the flags of the failed records
    const uint32_t err = tb.apb_read_checked(MRS_REG_ERR_STATUS);
    check(tb, (err & (1u << MRS_ERR_SNAP_READ)) && bool(err & (1u << MRS_ERR_FORMAT)) == item.format,
          "ERR_STATUS snapshot and format bits as the case sets them");
    tb.apb_write(MRS_REG_ERR_STATUS, err, 0);
    const uint32_t snap_errors = tb.apb_read_checked(MRS_REG_CNT_SNAP_ERRORS) - snap_before;
    const FrameEntries entries = frame_entries(tb, k);
    uint32_t flagged = 0, wrong = 0;
    for (const auto &words : entries.records) {
      const bool failing =
          std::count(item.ranges.begin(), item.ranges.end(), record_range(words)) > 0;
      const uint32_t flags = record_flags(words);
      flagged += (flags >> 1) & 1;
      wrong += failing != bool(flags & 2) || (failing && bool(flags & 0x40) != item.format);
    }
    check(tb, wrong == 0 && flagged > 0,
          std::to_string(flagged) + " records flagged at the failing range bins and no other");
    check(tb, snap_errors == flagged,
          "CNT_SNAP_ERRORS counted " + std::to_string(snap_errors) + " failed snapshots");
    check_mode_fields(tb, k);
    const ElevationTally tally = check_elevation_fields(tb, k);
    std::printf("  %zu records, %u skipped, %u skipped between computed ones\n",
                entries.records.size(), tally.skipped, tally.skipped_between);
    check(tb, tally.skipped_between > 0,
          "a failed detection right after a computed one, and a computed one after it");
    total.add(tally);
  }
  tb.clear_error_regions();
  ring_totals(tb);
  report_elevation(total);
  quiet_checks(tb);
}

// DMLE registers: reset values, fields and strobes
void dmle_register_checks(Testbench &tb) {
  std::printf("DMLE registers\n");
  const uint32_t ctrl = MRS_REG_DMLE_CTRL, tau1 = MRS_REG_DMLE_TAU1;
  const uint32_t tau_noise = MRS_REG_DMLE_TAU_NOISE, tau2 = MRS_REG_DMLE_TAU2;
  tb.check_registers_against_model({ctrl, tau1, tau_noise, tau2});
  check(tb, tb.apb_read(ctrl, 0) == 0x800 && tb.apb_read(tau1, 0) == 1311 &&
                tb.apb_read(tau_noise, 0) == 304 && tb.apb_read(tau2, 0) == 16384,
        "DMLE_CTRL, DMLE_TAU1, DMLE_TAU_NOISE and DMLE_TAU2 reset to 0x800, 1311, 304 and 16384");

  // Write every bit, and one byte of DMLE_TAU2
  for (uint32_t addr : {ctrl, tau1, tau_noise}) tb.apb_write(addr, 0xFFFFFFFF, 0);
  tb.apb_write(tau2, 0xFFFF1234, 0, 0x2);
  tb.check_registers_against_model({ctrl, tau1, tau_noise, tau2});
  check(tb, tb.apb_read(ctrl, 0) == 0xF01 && tb.apb_read(tau1, 0) == 0xFFFF &&
                tb.apb_read(tau_noise, 0) == 0xFFFF && tb.apb_read(tau2, 0) == 0x1200,
        "DMLE_CTRL bits 0 and 11:8, the thresholds' 16 bits and one strobed byte kept");
}

// Commits of element counts outside 3 to 8 with ENABLE set are refused. The
// commit of the first configuration, with LEN 3, arms the set, which then
// refuses writes.
void dmle_commit_checks(Testbench &tb, const Scene &scene) {
  std::printf("commits of element counts\n");
  const uint32_t ctrl = MRS_REG_DMLE_CTRL, tau2 = MRS_REG_DMLE_TAU2;
  tb.write_config(scene.configs.at(0));
  for (uint32_t length : {0u, 2u, 9u, 15u}) {
    tb.apb_write(ctrl, 1 | (length << 8), 0);
    tb.commit(1);
    check(tb, !(tb.apb_read(MRS_REG_STATUS, 0) & 2),
          "commit with ENABLE 1 and LEN " + std::to_string(length) + " refused, nothing armed");
  }
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  check(tb, tb.apb_read(MRS_REG_STATUS, 0) & 2, "commit with ENABLE 1 and LEN 3 armed the set");
  tb.apb_write(ctrl, 0x801, 1);
  tb.apb_write(tau2, 0, 1);
  tb.check_registers_against_model({ctrl, tau2});
  check(tb, tb.apb_read(ctrl, 0) == 0x301, "DMLE_CTRL unchanged while armed");
}

// Write words of tables 7 and 8 while an angle stage holds detections, with
// and without ANGLE_HOLD. Each is refused and leaves TBL_INDEX as it was.
void refused_table_writes(Testbench &tb) {
  tb.run_until([&] { return tb.apb_read(MRS_REG_STATUS) & (1u << 5); }, 2000000,
               "angle stage running");
  std::printf("large-table writes during the angle stage\n");
  tb.apb_write(MRS_REG_TBL_SEL, MRS_TBL_EL_PAIR, 0);
  tb.apb_write(MRS_REG_TBL_INDEX, 0, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0, 1);
  tb.apb_write(MRS_REG_TBL_DATA, 0x3FFFF, 1);
  tb.apb_write(MRS_REG_CTRL, 2, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0, 1);
  tb.apb_write(MRS_REG_TBL_SEL, MRS_TBL_EL_DIRECTION, 0);
  tb.apb_write(MRS_REG_TBL_INDEX, 5, 0);
  tb.apb_write(MRS_REG_TBL_DATA, 0xFF, 1);
  const uint32_t status = tb.apb_read(MRS_REG_STATUS, 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
  tb.check_registers_against_model({MRS_REG_TBL_SEL, MRS_REG_TBL_INDEX});
  check(tb, status & (1u << 5), "angle stage still running after the refused writes");
}

// Commits of the element count, then one frame of each count from 3 to 8 with
// table 8 for that count loaded under ANGLE_HOLD between frames, and last a
// commit with the feature off and LEN 15, which is not checked
void test_dmle_lengths(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  dmle_register_checks(tb);
  bring_up(tb, scene, 10, 0, false);
  dmle_commit_checks(tb, scene);
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t index = scene.frames[k].config;
    const auto cfg = scene_config(scene, index);
    const bool on = cfg[MRS_CFG_DMLE_CTRL] & 1;
    const uint32_t length = (cfg[MRS_CFG_DMLE_CTRL] >> 8) & 0xF;
    if (k > 0) {
      wait_frames(tb, k, 20000000);
      drain_ring(tb);
      if (on) load_elevation_pairs(tb, scene, length);
      tb.write_config(scene.configs.at(index));
      tb.commit(0);
      check(tb, tb.apb_read(MRS_REG_STATUS, 0) & 2,
            "commit with ENABLE " + std::to_string(on) + " and LEN " + std::to_string(length) +
                " armed the set");
    }
    std::printf("frame %u: elevation DML %s, LEN %u\n", k, on ? "on" : "off", length);
    stream_frame(tb, scene, k);
    if (k == 0) refused_table_writes(tb);
  }
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);

  tb.write_config(scene.configs.at(frames));
  tb.commit(0);
  check(tb, tb.apb_read(MRS_REG_STATUS, 0) & 2, "commit with ENABLE 0 and LEN 15 armed the set");

  ElevationTally total;
  for (uint32_t k = 0; k < frames; k++) {
    uint32_t cfg[MRS_CFG_WORDS] = {};
    mrs_model_frame_config(tb.model(), k, cfg);
    const ElevationTally tally = check_elevation_fields(tb, k);
    std::printf("  frame %u, LEN %u: %u single targets, %u pairs\n", k,
                (cfg[MRS_CFG_DMLE_CTRL] >> 8) & 0xF, tally.singles, tally.pairs);
    total.add(tally);
  }
  ring_totals(tb);
  report_elevation(total);
  check(tb, total.records > 0, "records with elevation DML on");
  quiet_checks(tb);
}

// BFP image of a range cube written in the 16-bit layout, with zero blocks for
// the missing slot of an odd N_tx
std::vector<uint8_t> bfp_range_cube(const std::vector<uint8_t> &cube, const uint32_t *cfg) {
  const uint32_t n_tx = cfg[MRS_CFG_N_TX], n_loop = cfg[MRS_CFG_N_LOOP];
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE];
  std::vector<uint8_t> out(MRS_CUBE_BYTES / 2, 0);
  int16_t i[MRS_N_RX], q[MRS_N_RX];
  uint32_t block[MRS_BFP_BLOCK_WORDS];
  for (uint32_t b = 0; b < n_range / 2; b++)
    for (uint32_t p = 0; p < (n_tx + 1) / 2; p++)
      for (uint32_t l = 0; l < n_loop; l++)
        for (uint32_t j = 0; j < 4; j++) {
          const uint32_t t = 2 * p + (j >> 1), bin = j & 1;
          if (t >= n_tx) continue;
          const uint64_t unit = ((uint64_t(b) * 12 + t) * 128 + l) * 128;
          for (uint32_t x = 0; x < MRS_N_RX; x++) {
            uint32_t word;
            std::memcpy(&word, &cube[unit + (x * 2 + bin) * 4], 4);
            i[x] = static_cast<int16_t>(word & 0xFFFF);
            q[x] = static_cast<int16_t>(word >> 16);
          }
          mrs_bfp_encode(i, q, block);
          std::memcpy(&out[((uint64_t(b) * 6 + p) * 128 + l) * 128 + 32 * j], block, 32);
        }
  return out;
}

// One frame from a preloaded range cube: the latency runs and the list overflow
enum class Preloaded { latency, latency_cap, overflow };

void test_preloaded(Testbench &tb, const Scene &scene, const std::string &dir, Preloaded mode) {
  const bool latency = mode != Preloaded::overflow;
  uint32_t cfg[MRS_CFG_WORDS] = {};
  for (const auto &entry : scene.configs.at(0)) cfg[(entry.first - MRS_REG_CFG_BASE) / 4] = entry.second;
  const uint64_t rc0 = cfg[MRS_CFG_RC_BASE0_LO] & 0xFFFFF000u;

  // Preload RC[0] and hold it against the acquisition's writes
  std::FILE *file = std::fopen((dir + "/range_cube.bin").c_str(), "rb");
  if (!file) {
    tb.fail("no range_cube.bin in the scene");
    return;
  }
  std::vector<uint8_t> cube(MRS_CUBE_BYTES);
  size_t got = std::fread(cube.data(), 1, cube.size(), file);
  std::fclose(file);
  if (cfg[MRS_CFG_CUBE_FORMAT] & 1) {
    cube = bfp_range_cube(cube, cfg);
    got = cube.size();
    std::printf("range cube encoded in the BFP format\n");
  }
  tb.memory().write(rc0, cube.data(), got);
  mrs_model_mem_write(tb.model(), rc0, cube.data(), got);
  tb.add_region(rc0, rc0 + MRS_CUBE_BYTES, 4);
  std::printf("preloaded %zu bytes of RC[0]\n", got);

  bring_up(tb, scene, 13);
  if (latency) tb.apb_write(MRS_REG_IRQ_ENABLE, 1u << MRS_IRQ_FRAME_DONE, 0);
  stream_frame(tb, scene, 0);
  tb.run_until([&] { return tb.stream_idle(); }, 100000000, "stream sent");
  const uint64_t last_sample = tb.last_beat_time;
  wait_frames(tb, 1, 20000000);
  const uint64_t summary = tb.last_summary_time;
  tb.run_until([&] { return tb.irq(); }, 100000, "interrupt");
  const uint64_t interrupt = tb.now();
  drain_ring(tb);
  ring_totals(tb);
  const uint32_t requests = mrs_model_frame_requests(tb.model(), 0);
  uint32_t summary_words[MRS_ENTRY_WORDS];
  mrs_model_entry(tb.model(), mrs_model_entry_count(tb.model()) - 1, summary_words);
  const uint32_t total = summary_words[1] >> 16, drops = summary_words[2] & 0xFFFF;
  std::printf("detections %u, kept %u, dropped %u\n", total, summary_words[1] & 0x1FFF, drops);
  if (!latency) {
    check(tb, drops > 0 && total > MRS_DET_MAX, "list overflow with a drop count");
    quiet_checks(tb);
    return;
  }
  if (mode == Preloaded::latency_cap) {
    // Count the records that wanted the two-target hypothesis, requested or capped
    uint32_t wanted = 0, capped = 0;
    uint32_t words[MRS_ENTRY_WORDS];
    for (uint32_t k = 0; k + 1 < mrs_model_entry_count(tb.model()); k++) {
      mrs_model_entry(tb.model(), k, words);
      if ((words[0] >> 30) != 1) continue;
      wanted += ((words[1] >> 26) & 1) | ((words[1] >> 27) & 1);
      capped += (words[1] >> 27) & 1;
    }
    const uint32_t cap = cfg[MRS_CFG_DML_REQ_CAP] & 0x1FFF;
    const uint32_t summary_flags = (summary_words[3] >> 16) & 0xFF;
    std::printf("request cap %u: %u records wanted two targets, %u requested, %u refused by the cap\n",
                cap, wanted, requests, capped);
    check(tb, total > MRS_DET_MAX && (summary_words[1] & 0x1FFF) == MRS_DET_MAX,
          "list overflow with " + std::to_string(MRS_DET_MAX) + " detections kept");
    check(tb, wanted > cap && requests == cap && capped == wanted - cap,
          "more records wanted two targets than the cap allows, and the cap was reached");
    check(tb, (summary_flags & 0x60) == 0x60, "summary flags list overflow and request cap");
  }
  std::printf("latency: last input sample at cycle %" PRIu64 ", last record and summary at %" PRIu64
              ", interrupt at %" PRIu64 "\n", last_sample, summary, interrupt);
  std::printf("latency: %" PRIu64 " cycles to the interrupt (target 5,000,000), %u records, "
              "%u two-target requests\n", interrupt - last_sample, tb.records_checked(), requests);
  if (frame_dmle(tb, 0))
    std::printf("latency: elevation DML on, %u records with two elevation targets\n",
                (summary_words[5] >> 16) & 0x1FFF);
  check(tb, interrupt - last_sample <= 5000000, "frame latency within 5,000,000 cycles");
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  const std::string test = plusarg(argc, argv, "test", "frames");
  const std::string dir = plusarg(argc, argv, "scene", "");
  const uint64_t seed = std::stoull(plusarg(argc, argv, "seed", "1"));
  const std::string coverage = plusarg(argc, argv, "coverage", "");
  Settings settings;
  settings.cube_check = plusarg(argc, argv, "cube_check", "0") == "1";
  settings.random_fill = plusarg(argc, argv, "random_fill", "0") == "1";
  settings.watchdog = std::stoull(plusarg(argc, argv, "watchdog", "400000"));
  settings.progress = std::stoull(plusarg(argc, argv, "progress", "0"));
  const uint32_t reset_cases = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "reset_cases", "6")));
  for (uint32_t k = 0; k < reset_cases; k++) reset_list.push_back(k);
  elevation_pairs_needed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "el_pairs", "0")));
  const std::string reset_names = plusarg(argc, argv, "reset_list", "");
  if (!reset_names.empty()) {
    reset_list.clear();
    size_t start = 0;
    while (start < reset_names.size()) {
      const size_t comma = std::min(reset_names.find(',', start), reset_names.size());
      reset_list.push_back(static_cast<uint32_t>(std::stoul(reset_names.substr(start, comma - start))));
      start = comma + 1;
    }
  }
  if (plusarg(argc, argv, "fast_memory", "0") == "1") {
    settings.aw_ready = settings.w_ready = settings.ar_ready = 1.0;
    settings.r_gap = settings.stream_gap = 0.0;
  }

  std::printf("test %s, seed %" PRIu64 ", scene %s\n", test.c_str(), seed, dir.c_str());
  Scene scene;
  if (!scene.load(dir)) {
    std::printf("cannot read the scene in %s\n0 passed, 1 failed\n", dir.c_str());
    return 1;
  }
  Testbench tb(argc, argv, seed, settings, coverage);
  if (settings.random_fill) fill_buffers(tb, scene, seed);

  static const std::map<std::string, std::function<void(Testbench &, const Scene &)>> tests = {
      {"frames", test_frames},         {"geometry", test_geometry}, {"aborts", test_aborts},
      {"errors", test_errors},         {"ring_full", test_ring_full}, {"stall", test_stall},
      {"resets", test_resets},         {"late_config", test_late_config},
      {"bfp_geometry", test_bfp_geometry}, {"bfp_switch", test_bfp_switch},
      {"bfp_errors", test_bfp_errors},   {"resets_bfp", test_resets},
      {"ddm_geometry", test_ddm_geometry}, {"ddm_switch", test_ddm_switch},
      {"ddm_errors", test_ddm_errors},   {"resets_ddm", test_resets},
      {"ddm_late_commit", test_ddm_late_commit}, {"ddm_sweep", test_ddm_geometry},
      {"dmle_frames", test_dmle_frames},   {"dmle_switch", test_dmle_switch},
      {"dmle_errors", test_dmle_errors},   {"dmle_lengths", test_dmle_lengths},
      {"resets_dmle", test_resets},
  };
  if (test == "latency" || test == "latency_bfp" || test == "latency_ddm" || test == "latency_ddm_bfp" ||
      test == "latency_dmle" || test == "latency_dmle_bfp" || test == "latency_dmle_ddm") {
    test_preloaded(tb, scene, dir, Preloaded::latency);
  } else if (test == "latency_cap" || test == "latency_cap_bfp" || test == "latency_cap_ddm" ||
             test == "latency_cap_dmle") {
    test_preloaded(tb, scene, dir, Preloaded::latency_cap);
  } else if (test == "overflow" || test == "overflow_bfp" || test == "overflow_ddm") {
    test_preloaded(tb, scene, dir, Preloaded::overflow);
  } else if (tests.count(test)) {
    tests.at(test)(tb, scene);
  } else {
    std::printf("unknown test %s\n0 passed, 1 failed\n", test.c_str());
    return 1;
  }

  tb.report_fields();
  tb.report_traffic();
  const bool passed = tb.errors() == 0;
  std::printf("test %s %s after %" PRIu64 " cycles with %u errors\n", test.c_str(),
              passed ? "passed" : "FAILED", tb.now(), tb.errors());
  std::printf("%d passed, %d failed\n", passed ? 1 : 0, passed ? 0 : 1);
  return passed ? 0 : 1;
}
