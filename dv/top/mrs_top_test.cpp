// Motueka-RSP top-level tests

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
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
using mrs_tb::VelocityFields;
using mrs_tb::VelocitySummary;
using mrs_tb::VelocityTarget;
using mrs_tb::record_velocity;
using mrs_tb::summary_velocity;

namespace {

const uint64_t kRingBase = 0x20000000;
const uint32_t kId = 0x4D520105;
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
// admitted the frame before it and before its own frame start arrives. The
// poll runs every 64 cycles
void run_frames_committed(Testbench &tb, const Scene &scene, uint32_t ring_log,
                          const std::function<void()> &poll) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  bring_up(tb, scene, ring_log);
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
          poll();
        }
        return tb.frames_done() >= frames;
      },
      40000000, "back-to-back frames");
  drain_ring(tb);
}

void run_back_to_back(Testbench &tb, const Scene &scene, ModeOverlap &overlap) {
  run_frames_committed(tb, scene, 12, [&] { overlap.poll(tb); });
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


// Velocity disambiguation

std::string scene_dir;

bool frame_vel(Testbench &tb, uint32_t frame) {
  uint32_t vel[MRS_VEL_WORDS] = {};
  return mrs_model_frame_vel_config(tb.model(), frame, vel) && (vel[MRS_VEL_CTRL] & 1);
}

// Register value of a scene configuration, or its reset value when the scene leaves it
uint32_t scene_register(const Scene &scene, uint32_t config, uint32_t addr, uint32_t reset) {
  for (const auto &entry : scene.configs.at(config))
    if (entry.first == addr) return entry.second;
  return reset;
}

bool scene_vel(const Scene &scene, uint32_t config) {
  return scene_register(scene, config, MRS_REG_VEL_CTRL, 0x0F00) & 1;
}

// Summary and records of one frame, from the entries the consumer took
struct VelocityFrame {
  bool summary = false;
  std::array<uint32_t, 8> summary_words{};
  std::vector<std::array<uint32_t, 8>> records;
};

VelocityFrame velocity_frame(const Testbench &tb, uint32_t frame) {
  VelocityFrame result;
  for (const auto &entry : tb.entries()) {
    if ((entry.words[0] & 0xFFFF) != frame) continue;
    if ((entry.words[0] >> 30) == 1) result.records.push_back(entry.words);
    if ((entry.words[0] >> 30) == 2) {
      result.summary = true;
      result.summary_words = entry.words;
    }
  }
  return result;
}

// What a frame with the feature on should show
struct VelocityExpect {
  bool on = false;
  bool usable = false;   // the frame before it left a kept map
  bool aborted = false;
  uint32_t k_max = 15;
};

// What the records showed, and how the targets of the scene came out
struct VelocityTally {
  uint32_t records = 0, resolved = 0, weak = 0, rotated = 0;
  uint32_t targets = 0, missing = 0, right = 0, wrong = 0, weak_targets = 0, unresolved = 0;
  uint32_t az_checked = 0, az_right = 0, no_candidate = 0, failed_right = 0;
  int32_t k_low = 99, k_high = -99;

  void add(const VelocityTally &other) {
    records += other.records;
    resolved += other.resolved;
    weak += other.weak;
    rotated += other.rotated;
    targets += other.targets;
    missing += other.missing;
    right += other.right;
    wrong += other.wrong;
    weak_targets += other.weak_targets;
    unresolved += other.unresolved;
    az_checked += other.az_checked;
    az_right += other.az_right;
    no_candidate += other.no_candidate;
    failed_right += other.failed_right;
    k_low = std::min(k_low, other.k_low);
    k_high = std::max(k_high, other.k_high);
  }
};

void report_velocity(const VelocityTally &tally) {
  std::printf("velocity records: %u, %u resolved (k %d to %d), %u rotated, %u weak, %u without a "
              "candidate; scene targets: %u, %u resolved with the right k, %u with a wrong k, "
              "%u weak, %u unresolved, %u without a record, %u with the right azimuth\n",
              tally.records, tally.resolved, tally.resolved ? tally.k_low : 0,
              tally.resolved ? tally.k_high : 0, tally.rotated, tally.weak, tally.no_candidate,
              tally.targets, tally.right, tally.wrong, tally.weak_targets, tally.unresolved,
              tally.missing, tally.az_right);
  if (tally.failed_right)
    std::printf("velocity records with a failed snapshot that kept the right k: %u\n",
                tally.failed_right);
}

// Outcome of one scene target in one frame
struct TargetOutcome {
  VelocityTarget target;
  bool found = false;
  bool failed = false;  // snapshot read or format error
  int32_t k_true = 0;
  VelocityFields fields{};
  uint32_t range = 0, doppler = 0, count = 0, az = 0, az2 = 0;
};

// Match each scene target inside the range span to the strongest record within
// 2.5 range bins and 2.5 Doppler bins (with the wrap) of it
std::vector<TargetOutcome> match_targets(const Scene &scene, uint32_t scene_frame,
                                         const VelocityFrame &entries, uint32_t n_range) {
  std::vector<TargetOutcome> outcomes;
  for (const VelocityTarget &target : scene.velocity) {
    if (target.frame != scene_frame) continue;
    if (target.range < 0.5 || target.range > n_range - 1.5) continue;
    TargetOutcome outcome;
    outcome.target = target;
    uint32_t best_snr = 0;
    for (const auto &words : entries.records) {
      const VelocityFields fields = record_velocity(words.data());
      const double range_gap = std::abs(double(record_range(words)) - target.range);
      const double bin_gap =
          std::abs(std::remainder(double(fields.folded) - target.doppler, 128.0));
      const uint32_t snr = words[4] & 0x1FF;
      if (range_gap > 2.5 || bin_gap > 2.5 || (outcome.found && snr <= best_snr)) continue;
      outcome.found = true;
      best_snr = snr;
      outcome.fields = fields;
      outcome.k_true = static_cast<int32_t>(std::lround((target.doppler - fields.folded) / 128.0));
      outcome.range = record_range(words);
      outcome.doppler = record_doppler(words);
      outcome.count = (words[1] >> 16) & 3;
      outcome.failed = (record_flags(words) & 2) != 0;
      outcome.az = words[2] & 0xFF;
      outcome.az2 = (words[2] >> 16) & 0xFF;
    }
    outcomes.push_back(outcome);
  }
  return outcomes;
}

bool azimuth_right(const TargetOutcome &outcome) {
  const long az = std::lround(outcome.target.az);
  return std::labs(long(outcome.az) - az) <= 2 ||
         (outcome.count == 2 && std::labs(long(outcome.az2) - az) <= 2);
}

// Check the velocity fields of one frame against the rules of the feature,
// without the model, and the resolved wrap counts against the scene. A frame
// with the feature off has them all zero. In a frame with it on, flag 11 is
// set, flag 12 tells whether the kept map was usable, vel_resolved counts the
// resolved records, an unresolved record has k = 0, and no record is both
// resolved and weak. Without a usable map no record is resolved or weak.
VelocityTally check_velocity_fields(Testbench &tb, const Scene &scene, uint32_t frame,
                                    const VelocityExpect &expect, int32_t scene_frame = -1,
                                    uint32_t n_range = 0) {
  VelocityTally tally;
  const VelocityFrame entries = velocity_frame(tb, frame);
  const std::string name = "frame " + std::to_string(frame);
  if (!entries.summary) {
    tb.fail(name + ": no summary");
    return tally;
  }
  const VelocitySummary summary = summary_velocity(entries.summary_words.data());
  const bool ddm = frame_ddm(tb, frame);
  uint32_t broken = 0;
  for (const auto &words : entries.records) {
    const VelocityFields fields = record_velocity(words.data());
    if (!expect.on) {
      broken += fields.resolved || fields.weak || (!ddm && fields.doppler_full != 0);
      continue;
    }
    tally.records++;
    tally.resolved += fields.resolved;
    tally.weak += fields.weak;
    if (fields.resolved && fields.k != 0) tally.rotated++;
    if (expect.usable && !fields.resolved && !fields.weak) tally.no_candidate++;
    if (fields.resolved) {
      tally.k_low = std::min(tally.k_low, fields.k);
      tally.k_high = std::max(tally.k_high, fields.k);
    }
    const bool in_range = fields.doppler_full >= -1984 && fields.doppler_full <= 1983 &&
                          (fields.doppler_full - fields.folded) % 128 == 0 &&
                          std::abs(fields.k) <= int32_t(expect.k_max);
    broken += (fields.resolved && fields.weak) || !in_range ||
              (!fields.resolved && fields.doppler_full != fields.folded) ||
              (!expect.usable && (fields.resolved || fields.weak));
  }
  check(tb, broken == 0,
        name + ": velocity fields of " + std::to_string(entries.records.size()) +
            " records follow the rules (" + std::to_string(broken) + " do not)");
  const bool no_map = expect.on && !expect.usable;
  check(tb, summary.on == expect.on && summary.no_map == no_map &&
                summary.resolved == (expect.on ? tally.resolved : 0),
        name + (expect.on ? ", feature on" : ", feature off") + ": summary flag 11 " +
            std::to_string(summary.on) + ", flag 12 " + std::to_string(summary.no_map) +
            " (expected " + std::to_string(no_map) + "), vel_resolved " +
            std::to_string(summary.resolved) + " of " + std::to_string(tally.resolved) +
            " records");
  if (expect.aborted)
    check(tb, (entries.summary_words[3] >> 16) & 1 && entries.records.empty(),
          name + ": aborted, summary flag 0 and no records");

  // Check the wrap counts against the scene
  if (!expect.on || !expect.usable || scene_frame < 0) return tally;
  for (const TargetOutcome &outcome :
       match_targets(scene, static_cast<uint32_t>(scene_frame), entries, n_range)) {
    tally.targets++;
    if (!outcome.found) {
      tally.missing++;
      std::printf("  %s: no record of the target at range %.1f, D %.1f\n", name.c_str(),
                  outcome.target.range, outcome.target.doppler);
      continue;
    }
    if (outcome.fields.resolved && outcome.fields.k == outcome.k_true) {
      tally.right++;
      tally.failed_right += outcome.failed;
      tally.az_checked += !outcome.failed;
      tally.az_right += !outcome.failed && azimuth_right(outcome);
    } else if (outcome.fields.resolved) {
      tally.wrong++;
      std::printf("  %s: range %u, bin %u resolved with k %d, the scene has k %d (D %.1f)\n",
                  name.c_str(), outcome.range, outcome.doppler, outcome.fields.k,
                  outcome.k_true, outcome.target.doppler);
    } else if (outcome.fields.weak) {
      tally.weak_targets++;
      std::printf("  %s: range %u, bin %u weak, the scene has k %d\n", name.c_str(),
                  outcome.range, outcome.doppler, outcome.k_true);
    } else {
      tally.unresolved++;
      std::printf("  %s: range %u, bin %u unresolved, the scene has k %d\n", name.c_str(),
                  outcome.range, outcome.doppler, outcome.k_true);
    }
  }
  return tally;
}

// Expectation of each frame of a run in which frame k takes scene frame k. A
// frame uses the kept map when the frame before it had the feature on and was
// not aborted.
std::vector<VelocityExpect> velocity_expectations(Testbench &tb, const Scene &scene,
                                                  uint32_t frames) {
  std::vector<VelocityExpect> expect(frames);
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t config = scene.frames[k].config;
    expect[k].on = scene_vel(scene, config);
    expect[k].k_max = (scene_register(scene, config, MRS_REG_VEL_CTRL, 0x0F00) >> 8) & 0xF;
    expect[k].aborted = velocity_frame(tb, k).summary &&
                        ((velocity_frame(tb, k).summary_words[3] >> 16) & 1);
    expect[k].usable =
        expect[k].on && k > 0 && expect[k - 1].on && !expect[k - 1].aborted && !expect[k].aborted;
  }
  return expect;
}

// Frames of a run, each checked against its expectation and its scene frame
VelocityTally check_velocity_run(Testbench &tb, const Scene &scene, uint32_t frames,
                                 const std::vector<VelocityExpect> &expect) {
  VelocityTally total;
  for (uint32_t k = 0; k < frames; k++) {
    const uint32_t config = scene.frames[k].config;
    const uint32_t n_range = scene_register(scene, config, MRS_REG_CFG_BASE + 4 * MRS_CFG_N_RANGE, 256);
    check(tb, frame_vel(tb, k) == expect[k].on,
          "frame " + std::to_string(k) + " admitted with the feature " +
              (expect[k].on ? "on" : "off") + " as its configuration says");
    const VelocityTally tally =
        check_velocity_fields(tb, scene, k, expect[k], static_cast<int32_t>(k), n_range);
    if (expect[k].on)
      std::printf("  frame %u: %u records, %u resolved, %u weak%s\n", k, tally.records,
                  tally.resolved, tally.weak, expect[k].usable ? "" : ", no usable kept map");
    total.add(tally);
  }
  return total;
}

// Share of the scene's targets resolved with the right k, which must be most
// of them, with none resolved wrongly and the azimuth of the rotated snapshots right
void check_resolution(Testbench &tb, const VelocityTally &total, double share) {
  const double right = total.targets ? double(total.right) / total.targets : 0.0;
  char text[200];
  std::snprintf(text, sizeof text,
                "%u of %u scene targets resolved with the right k (%.0f%%, at least %.0f%%), "
                "none with a wrong one (%u)",
                total.right, total.targets, 100 * right, 100 * share, total.wrong);
  check(tb, total.targets > 0 && right >= share && total.wrong == 0, text);
  std::snprintf(text, sizeof text,
                "%u of %u targets resolved with the right k and read without error have the "
                "azimuth of the scene within two steering indices",
                total.az_right, total.az_checked);
  check(tb, total.az_checked > 0 && total.az_right * 10 >= total.az_checked * 9, text);
}

// Preload a range cube of the scene into a buffer and hold it against the
// acquisition's writes, in the BFP layout when the configuration asks for it
bool preload_cube(Testbench &tb, const std::string &name, uint64_t base, const uint32_t *cfg) {
  std::FILE *file = std::fopen((scene_dir + "/" + name).c_str(), "rb");
  if (!file) {
    tb.fail("no " + name + " in the scene");
    return false;
  }
  std::vector<uint8_t> cube(MRS_CUBE_BYTES);
  size_t got = std::fread(cube.data(), 1, cube.size(), file);
  std::fclose(file);
  if (cfg[MRS_CFG_CUBE_FORMAT] & 1) {
    cube = bfp_range_cube(cube, cfg);
    got = cube.size();
  }
  tb.memory().write(base, cube.data(), got);
  mrs_model_mem_write(tb.model(), base, cube.data(), got);
  tb.add_region(base, base + MRS_CUBE_BYTES, 4);
  std::printf("preloaded %s, %zu bytes at 0x%" PRIx64 "\n", name.c_str(), got, base);
  return true;
}

// Both range cubes of a preloaded scene, frame 0 in RC[0] and frame 1 in RC[1],
// each in the format and geometry of its frame
bool preload_cubes(Testbench &tb, const Scene &scene) {
  for (uint32_t slot = 0; slot < 2; slot++) {
    const auto image = scene_config(scene, scene.frames.at(slot).config);
    uint32_t cfg[MRS_CFG_WORDS] = {};
    std::copy(image.begin(), image.end(), cfg);
    const int lo = slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO;
    if (!preload_cube(tb, "range_cube" + std::to_string(slot) + ".bin", cfg_base(image, lo), cfg))
      return false;
  }
  return true;
}

// Interleaved frames on one configuration per format, committed as the scene
// lists them. Most targets are resolved with the k of the scene, and the
// rotated snapshots give the azimuth of the scene and equal the model.
void test_vel_frames(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  ModeOverlap overlap;
  run_back_to_back(tb, scene, overlap);

  std::string formats;
  bool as_scene = true;
  for (uint32_t k = 0; k < frames; k++) {
    const bool bfp = scene_config(scene, scene.frames[k].config)[MRS_CFG_CUBE_FORMAT] & 1;
    as_scene = as_scene && frame_bfp(tb, k) == bfp;
    formats += std::string(k ? ", " : "") + (frame_bfp(tb, k) ? "BFP" : "16-bit");
  }
  check(tb, as_scene, "frame formats " + formats);
  const auto expect = velocity_expectations(tb, scene, frames);
  const VelocityTally total = check_velocity_run(tb, scene, frames, expect);
  ring_totals(tb);
  report_velocity(total);
  check_resolution(tb, total, 0.8);
  check(tb, total.k_low < 0 && total.k_high > 0,
        "targets wrapped in both directions (k " + std::to_string(total.k_low) + " to " +
            std::to_string(total.k_high) + ")");
  check(tb, total.rotated > 0,
        std::to_string(total.rotated) + " rotated records matched the model bit for bit");
  quiet_checks(tb);
}

// An aborted frame inside the sequence. The frame after it finds no usable
// kept map, and the one after that uses the map of the frame after the abort.
void test_vel_abort(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 10);
  for (uint32_t k = 0; k < scene.frames.size(); k++) stream_frame(tb, scene, k);
  tb.run_until([&] { return tb.stream_idle(); }, 40000000, "stream sent");
  const uint32_t frames = mrs_model_frame_count(tb.model());
  check(tb, frames == scene.frames.size(),
        std::to_string(frames) + " frames admitted, one for each frame of the scene");
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);

  const auto expect = velocity_expectations(tb, scene, frames);
  uint32_t aborted = frames;
  for (uint32_t k = 0; k < frames; k++)
    if (expect[k].aborted) aborted = std::min(aborted, k);
  check(tb, aborted > 0 && aborted + 2 < frames,
        "frame " + std::to_string(aborted) + " aborted inside the sequence");
  const VelocityTally total = check_velocity_run(tb, scene, frames, expect);
  if (aborted + 2 < frames) {
    check(tb, !expect[aborted + 1].usable && expect[aborted + 2].usable,
          "frame " + std::to_string(aborted + 1) + " expected without a kept map, frame " +
              std::to_string(aborted + 2) + " with the map of frame " + std::to_string(aborted + 1));
    const VelocityFrame after = velocity_frame(tb, aborted + 2);
    const VelocitySummary summary = summary_velocity(after.summary_words.data());
    check(tb, summary.resolved > 0,
          "frame " + std::to_string(aborted + 2) + " resolved " + std::to_string(summary.resolved) +
              " records");
  }
  check(tb, mrs_model_register(tb.model(), MRS_REG_CNT_ABORTS) == 1, "the model saw one abort");
  ring_totals(tb);
  report_velocity(total);
  check_resolution(tb, total, 0.8);
  quiet_checks(tb);
}

// Detection stage of a frame with the feature in one setting while the next
// frame, in the other setting, acquires. Index [detection frame has the feature on].
struct DetectionOverlap {
  bool seen[2] = {};

  void poll(Testbench &tb) {
    const uint32_t before = tb.apb_read(MRS_REG_FRAME_NEXT);
    const uint32_t status = tb.apb_read(MRS_REG_STATUS);
    const uint32_t after = tb.apb_read(MRS_REG_FRAME_NEXT);
    if (before != after || before < 2 || !(status & (1u << 4))) return;

    // The newest frame still acquires, so the detection stage is the older frame's
    const uint32_t newest = before - 1, older = newest - 1;
    if (((status >> (16 + 2 * (newest & 1))) & 3) != 1) return;
    if (mrs_model_frame_count(tb.model()) <= newest) return;
    const bool on = frame_vel(tb, older);
    if (on == frame_vel(tb, newest) || seen[on]) return;
    seen[on] = true;
    std::printf("  frame %u (feature %s) acquires while frame %u (feature %s) is in its "
                "detection stage\n", newest, on ? "off" : "on", older, on ? "on" : "off");
  }
};

// The feature off, then on, a DDM frame between frames with it on, and off
// again, committed frame by frame while the frame before runs
void test_vel_switch(Testbench &tb, const Scene &scene) {
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  ModeOverlap angle;
  angle.mode = frame_vel;
  angle.names[0] = "feature off";
  angle.names[1] = "feature on";
  DetectionOverlap detection;
  run_frames_committed(tb, scene, 12, [&] {
    angle.poll(tb);
    detection.poll(tb);
  });

  std::string settings;
  for (uint32_t k = 0; k < frames; k++)
    settings += std::string(k ? ", " : "") +
                (frame_ddm(tb, k) ? "DDM" : frame_vel(tb, k) ? "on" : "off");
  std::printf("frame settings: %s\n", settings.c_str());
  const auto expect = velocity_expectations(tb, scene, frames);
  DdmTally ddm;
  for (uint32_t k = 0; k < frames; k++) {
    const bool scene_ddm = scene_config(scene, scene.frames[k].config)[MRS_CFG_MIMO_MODE] & 1;
    check(tb, frame_ddm(tb, k) == scene_ddm,
          "frame " + std::to_string(k) + (scene_ddm ? " in DDM" : " in TDM"));

    // Check the DDM fields of frames with the feature off only, because a TDM record
    // with it on carries its unwrapped index in doppler_full
    if (!expect[k].on) ddm.add(check_mode_fields(tb, k));
    if (k > 0 && scene_ddm && k + 1 < frames && expect[k + 1].on)
      check(tb, !expect[k + 1].usable,
            "frame " + std::to_string(k + 1) + " after the DDM frame expected without a kept map");
  }
  const VelocityTally total = check_velocity_run(tb, scene, frames, expect);
  check(tb, detection.seen[1],
        "a detection stage with the feature on overlapped the acquisition of a frame with it off");
  check(tb, detection.seen[0],
        "a detection stage with the feature off overlapped the acquisition of a frame with it on");
  ring_totals(tb);
  report_tally(ddm);
  report_velocity(total);
  check(tb, ddm.records > 0, "DDM records were produced");
  check_resolution(tb, total, 0.8);
  quiet_checks(tb);
}

// VEL registers: reset values, fields, byte strobes and neighbouring addresses
void vel_register_checks(Testbench &tb) {
  std::printf("VEL registers\n");
  const uint32_t reset[MRS_VEL_WORDS] = {0x0F00, 0x4000, 0x4000, 0, 0, 0x1000, 0, 0x0100};
  std::vector<uint32_t> addrs;
  for (uint32_t w = 0; w < MRS_VEL_WORDS; w++) addrs.push_back(mrs_tb::vel_register(w));
  tb.check_registers_against_model(addrs);
  bool at_reset = true;
  for (uint32_t w = 0; w < MRS_VEL_WORDS; w++)
    at_reset = at_reset && tb.apb_read(mrs_tb::vel_register(w), 0) == reset[w];
  check(tb, at_reset, "VEL_CTRL to VEL_WEAK reset to 0x0F00, 0x4000, 0x4000, 0, 0, 0x1000, 0 and 0x0100");

  // Write every bit, then one byte at a time
  for (uint32_t addr : addrs) tb.apb_write(addr, 0xFFFFFFFF, 0);
  tb.check_registers_against_model(addrs);
  bool fields = tb.apb_read(MRS_REG_VEL_CTRL, 0) == 0x0F01;
  for (uint32_t w = 1; w < MRS_VEL_WORDS; w++)
    fields = fields && tb.apb_read(mrs_tb::vel_register(w), 0) == 0xFFFF;
  check(tb, fields, "VEL_CTRL keeps bits 0 and 11:8, the other registers bits 15:0");
  tb.apb_write(MRS_REG_VEL_RHO_EVEN, 0x12345678, 0, 0x1);
  tb.apb_write(MRS_REG_VEL_MU_ODD, 0x12345678, 0, 0x2);
  tb.apb_write(MRS_REG_VEL_GAIN, 0x12345678, 0, 0xC);
  tb.apb_write(MRS_REG_VEL_CTRL, 0x00000300, 0, 0x2);
  tb.check_registers_against_model(addrs);
  check(tb, tb.apb_read(MRS_REG_VEL_RHO_EVEN, 0) == 0xFF78 &&
                tb.apb_read(MRS_REG_VEL_MU_ODD, 0) == 0x56FF &&
                tb.apb_read(MRS_REG_VEL_GAIN, 0) == 0xFFFF &&
                tb.apb_read(MRS_REG_VEL_CTRL, 0) == 0x0301,
        "byte strobes: one byte of VEL_RHO_EVEN, VEL_MU_ODD and VEL_CTRL, none of VEL_GAIN's field");

  // Check that the gap before the block and the word after it are unmapped
  for (uint32_t addr : {0x1BCu, 0x1E0u}) {
    tb.apb_read(addr, 1);
    tb.apb_write(addr, 0xFFFFFFFF, 1);
  }
  for (uint32_t w = 0; w < MRS_VEL_WORDS; w++) tb.apb_write(mrs_tb::vel_register(w), reset[w], 0);
}

// Commit the pending set and check whether it armed, against the model
void velocity_commit(Testbench &tb, bool accepted, const std::string &what) {
  tb.commit(accepted ? 0 : 1);
  const bool armed = tb.apb_read(MRS_REG_STATUS, 0) & 2;
  check(tb, armed == accepted && bool(mrs_model_armed(tb.model())) == accepted,
        what + (accepted ? " accepted, the set armed" : " refused, nothing armed"));
}

// Refused and accepted commits of the VEL limits, each accepted one followed by
// a frame that takes it, and writes refused while the set is armed
void test_vel_commit(Testbench &tb, const Scene &scene) {
  vel_register_checks(tb);
  bring_up(tb, scene, 10, 0, false);
  const uint32_t mode = MRS_REG_CFG_BASE + 4 * MRS_CFG_MIMO_MODE;
  const uint32_t n_ddm = MRS_REG_CFG_BASE + 4 * MRS_CFG_N_DDM;

  // Set up the pending set of a configuration, then change the VEL fields
  auto pending = [&](uint32_t ctrl, uint32_t rho_even, uint32_t rho_odd) {
    tb.write_config(scene.configs.at(0));
    tb.apb_write(MRS_REG_VEL_CTRL, ctrl, 0);
    tb.apb_write(MRS_REG_VEL_RHO_EVEN, rho_even, 0);
    tb.apb_write(MRS_REG_VEL_RHO_ODD, rho_odd, 0);
  };

  std::printf("commits refused with the feature on\n");
  pending(mrs_tb::vel_ctrl(true, 15), 0x399A, 0x471C);
  tb.apb_write(mode, 1, 0);
  tb.apb_write(n_ddm, 1, 0);
  velocity_commit(tb, false, "commit with ENABLE and MIMO_MODE.DDM (M 2, N_ddm 1)");
  tb.apb_write(mode, 0, 0);
  velocity_commit(tb, true, "the same commit in TDM");
  check(tb, tb.apb_read(MRS_REG_VEL_CTRL, 0) == 0x0F01, "VEL_CTRL reads back while armed");
  tb.apb_write(MRS_REG_VEL_CTRL, 0x0100, 1);
  tb.apb_write(MRS_REG_VEL_WEAK, 0, 1);
  tb.check_registers_against_model({MRS_REG_VEL_CTRL, MRS_REG_VEL_WEAK});
  check(tb, tb.apb_read(MRS_REG_VEL_CTRL, 0) == 0x0F01 && tb.apb_read(MRS_REG_VEL_WEAK, 0) == 0x100,
        "VEL writes refused while armed");
  stream_frame(tb, scene, 0);
  tb.run_until([&] { return mrs_model_frame_count(tb.model()) >= 1 && !(tb.apb_read(MRS_REG_STATUS) & 2); },
               5000000, "frame 0 admitted");

  struct Limit {
    uint32_t ctrl, rho_even, rho_odd;
    bool accepted;
    const char *what;
  };
  const Limit limits[] = {
      {mrs_tb::vel_ctrl(true, 0), 0x399A, 0x471C, false, "K of 0"},
      {mrs_tb::vel_ctrl(true, 15), 0x1FFF, 0x471C, false, "VEL_RHO_EVEN of 0x1FFF"},
      {mrs_tb::vel_ctrl(true, 15), 0x8000, 0x471C, false, "VEL_RHO_EVEN of 0x8000"},
      {mrs_tb::vel_ctrl(true, 15), 0x399A, 0x1FFF, false, "VEL_RHO_ODD of 0x1FFF"},
      {mrs_tb::vel_ctrl(true, 15), 0x399A, 0x8000, false, "VEL_RHO_ODD of 0x8000"},
      {mrs_tb::vel_ctrl(true, 15), 0xFFFF, 0x0000, false,
       "VEL_RHO_EVEN of 0xFFFF and VEL_RHO_ODD of 0"},
      {mrs_tb::vel_ctrl(true, 1), 0x2000, 0x7FFF, true,
       "K of 1, VEL_RHO_EVEN of 0x2000, VEL_RHO_ODD of 0x7FFF"},
      {mrs_tb::vel_ctrl(true, 15), 0x7FFF, 0x2000, true,
       "K of 15, VEL_RHO_EVEN of 0x7FFF, VEL_RHO_ODD of 0x2000"},
      {mrs_tb::vel_ctrl(false, 0), 0x0000, 0xFFFF, true,
       "feature off with K of 0, VEL_RHO_EVEN of 0, VEL_RHO_ODD of 0xFFFF"},
      {mrs_tb::vel_ctrl(true, 15), 0x399A, 0x471C, true, "feature on again"}};

  // Give each accepted commit to the next frame, one frame at a time
  uint32_t frame = 1;
  for (const Limit &limit : limits) {
    if (limit.accepted) {
      wait_frames(tb, frame, 20000000);
      drain_ring(tb);
    }
    pending(limit.ctrl, limit.rho_even, limit.rho_odd);
    velocity_commit(tb, limit.accepted, std::string("commit with ") + limit.what);
    if (!limit.accepted) continue;
    std::printf("frame %u: VEL_CTRL 0x%04x, rho 0x%04x and 0x%04x\n", frame, limit.ctrl,
                limit.rho_even, limit.rho_odd);
    stream_frame(tb, scene, frame);
    tb.run_until([&] { return mrs_model_frame_count(tb.model()) > frame && !(tb.apb_read(MRS_REG_STATUS) & 2); },
                 5000000, "frame admitted");
    uint32_t vel[MRS_VEL_WORDS] = {};
    mrs_model_frame_vel_config(tb.model(), frame, vel);
    check(tb, vel[MRS_VEL_CTRL] == limit.ctrl && vel[MRS_VEL_RHO_EVEN] == limit.rho_even &&
                  vel[MRS_VEL_RHO_ODD] == limit.rho_odd,
          "frame " + std::to_string(frame) + " took the committed VEL fields");
    frame++;
  }
  wait_frames(tb, frame, 20000000);
  drain_ring(tb);

  // Check the flags of every frame. Frame 0 is the first of its sequence, 1 and 2
  // have a kept map, 3 has the feature off and 4 follows it.
  const bool on[] = {true, true, true, false, true};
  VelocityTally total;
  for (uint32_t k = 0; k < frame && k < 5; k++) {
    VelocityExpect expect;
    expect.on = on[k];
    expect.usable = on[k] && k > 0 && on[k - 1];
    expect.k_max = k == 1 ? 1 : 15;
    total.add(check_velocity_fields(tb, scene, k, expect));
  }
  ring_totals(tb);
  report_velocity(total);
  check(tb, tb.records_checked() > 0, "records were produced");
  quiet_checks(tb);
}

// Two targets in one range bin at different velocities, one 10 dB stronger.
// The snapshots of range bin 15 in DC[0] fail from frame 2 on, and those records
// keep their wrap count.
void test_vel_strong(Testbench &tb, const Scene &scene) {
  const uint32_t failing = 15;
  const uint64_t dc0 = cfg_base(scene_config(scene, 0), MRS_CFG_DC_BASE0_LO);
  const uint64_t range_bytes = 128 * 768;
  tb.on_frame_done = [&](uint32_t frame) {
    if (frame == 0)
      tb.add_region(dc0 + failing * range_bytes, dc0 + (failing + 1) * range_bytes, 1, 2);
  };
  bring_up(tb, scene, 10);
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  for (uint32_t k = 0; k < frames; k++) stream_frame(tb, scene, k);
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);
  tb.on_frame_done = nullptr;
  tb.clear_error_regions();
  const auto expect = velocity_expectations(tb, scene, frames);
  const VelocityTally total = check_velocity_run(tb, scene, frames, expect);

  // Count the failed snapshots of frame 2 and those that kept a resolved k
  uint32_t failed = 0, kept = 0;
  for (const auto &words : velocity_frame(tb, 2).records) {
    if (!(record_flags(words) & 2)) continue;
    const VelocityFields fields = record_velocity(words.data());
    failed += record_range(words) == failing;
    kept += fields.resolved && fields.k != 0;
  }
  check(tb, failed > 0 && failed == mrs_model_register(tb.model(), MRS_REG_CNT_SNAP_ERRORS),
        std::to_string(failed) + " records of frame 2 with a failed snapshot, all at range " +
            std::to_string(failing));
  check(tb, kept > 0 && total.failed_right > 0,
        std::to_string(kept) + " of them resolved with k not zero, " +
            std::to_string(total.failed_right) + " with the k of the scene");

  // Count the frames in which both targets of a range bin were resolved rightly
  uint32_t pairs = 0;
  for (uint32_t k = 1; k < frames; k++) {
    const uint32_t n_range =
        scene_register(scene, scene.frames[k].config, MRS_REG_CFG_BASE + 4 * MRS_CFG_N_RANGE, 256);
    const auto outcomes = match_targets(scene, k, velocity_frame(tb, k), n_range);
    for (size_t a = 0; a < outcomes.size(); a++)
      for (size_t b = a + 1; b < outcomes.size(); b++) {
        const TargetOutcome &one = outcomes[a], &two = outcomes[b];
        if (std::abs(one.target.range - two.target.range) > 0.5 || !one.found || !two.found)
          continue;
        const bool right = one.fields.resolved && one.fields.k == one.k_true &&
                           two.fields.resolved && two.fields.k == two.k_true;
        pairs += right;
        std::printf("  frame %u, range %.1f: D %.1f and %.1f (%.1f dB), %s\n", k,
                    one.target.range, one.target.doppler, two.target.doppler,
                    20 * std::log10(two.target.amp / one.target.amp),
                    right ? "both resolved with the right k" : "not both resolved");
      }
  }
  ring_totals(tb);
  report_velocity(total);
  check(tb, pairs > 0, std::to_string(pairs) + " pairs in one range bin both resolved with the right k");
  check_resolution(tb, total, 0.8);
  quiet_checks(tb);
}

// An exact alias: with VEL_RHO of a frame's parity times n a multiple of 1 and
// a migration of zero, hypotheses n apart read one cell. A target whose k has
// such a partner inside -K to K must come out weak, with k = 0, and every
// other target resolved.
void test_vel_alias(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 10);
  const uint32_t frames = static_cast<uint32_t>(scene.frames.size());
  for (uint32_t k = 0; k < frames; k++) stream_frame(tb, scene, k);
  wait_frames(tb, frames, 20000000);
  drain_ring(tb);
  const auto expect = velocity_expectations(tb, scene, frames);
  const VelocityTally total = check_velocity_run(tb, scene, frames, expect);

  uint32_t aliased = 0, aliased_weak = 0, clear = 0, clear_right = 0;
  for (uint32_t k = 1; k < frames; k++) {
    if (!expect[k].usable) continue;
    const uint32_t config = scene.frames[k].config;
    const bool odd = k & 1;
    const uint32_t rho = scene_register(scene, config, odd ? MRS_REG_VEL_RHO_ODD : MRS_REG_VEL_RHO_EVEN, 0x4000);
    const uint32_t mu = scene_register(scene, config, odd ? MRS_REG_VEL_MU_ODD : MRS_REG_VEL_MU_EVEN, 0);
    const int32_t k_max = static_cast<int32_t>(expect[k].k_max);
    const uint32_t n_range = scene_register(scene, config, MRS_REG_CFG_BASE + 4 * MRS_CFG_N_RANGE, 256);
    for (const TargetOutcome &outcome : match_targets(scene, k, velocity_frame(tb, k), n_range)) {
      if (!outcome.found) continue;
      bool partner = false;
      for (int32_t n = 1; n <= 2 * k_max; n++)
        if ((rho * uint32_t(n)) % 16384 == 0 && (mu & 0xFFFF) == 0 &&
            (std::abs(outcome.k_true + n) <= k_max || std::abs(outcome.k_true - n) <= k_max))
          partner = true;
      const VelocityFields &fields = outcome.fields;
      if (partner) {
        aliased++;
        const bool weak = fields.weak && !fields.resolved && fields.doppler_full == fields.folded;
        aliased_weak += weak;
        if (!weak)
          std::printf("  frame %u: range %u, bin %u, k %d has an alias and is not weak\n", k,
                      outcome.range, outcome.doppler, outcome.k_true);
      } else {
        clear++;
        clear_right += fields.resolved && fields.k == outcome.k_true;
      }
    }
  }
  ring_totals(tb);
  report_velocity(total);
  check(tb, aliased > 0 && aliased_weak == aliased,
        std::to_string(aliased_weak) + " of " + std::to_string(aliased) +
            " targets with an exact alias inside -K to K weak, unresolved and unrotated");
  check(tb, clear > 0 && clear_right * 10 >= clear * 9,
        std::to_string(clear_right) + " of " + std::to_string(clear) +
            " targets without an alias resolved with the right k");
  check(tb, total.wrong == 0, "no target resolved with a wrong k");
  quiet_checks(tb);
}

// List overflow in a frame with the feature on: frame 1 has more detections
// than the list holds, the overflow passes keep the strongest, and the
// disambiguation pass tests the final list against the map of frame 0. Frame
// 0 has few loops and a Hann window, frame 1 the loops and rectangular window
// that keep a dense grid of cells apart, so its configuration is committed once
// frame 0 is admitted.
void test_vel_overflow(Testbench &tb, const Scene &scene) {
  if (!preload_cubes(tb, scene)) return;
  bring_up(tb, scene, 13);
  stream_frame(tb, scene, 0);
  tb.run_until([&] { return mrs_model_frame_count(tb.model()) >= 1 && !(tb.apb_read(MRS_REG_STATUS) & 2); },
               5000000, "frame 0 admitted");
  tb.write_config(scene.configs.at(scene.frames.at(1).config));
  tb.commit(0);
  stream_frame(tb, scene, 1);
  wait_frames(tb, 2, 20000000);
  drain_ring(tb);
  const auto expect = velocity_expectations(tb, scene, 2);
  const VelocityTally total = check_velocity_run(tb, scene, 2, expect);

  const VelocityFrame entries = velocity_frame(tb, 1);
  const uint32_t *summary = entries.summary_words.data();
  const uint32_t total_found = summary[1] >> 16, drops = summary[2] & 0xFFFF;
  std::printf("frame 1: %u detections, %zu kept, %u dropped\n", total_found, entries.records.size(),
              drops);
  check(tb, entries.records.size() == MRS_DET_MAX && drops > 0 && ((summary[3] >> 16) & 0x20),
        "frame 1 overflowed the list, with drops and summary flag 5");
  check(tb, total.no_candidate > 0,
        std::to_string(total.no_candidate) + " records of frame 1 without a candidate");
  ring_totals(tb);
  report_velocity(total);
  check_resolution(tb, total, 0.8);
  quiet_checks(tb);
}

// Rising and falling edges of STATUS.DETECT_BUSY, polled every few cycles
struct DetectWatch {
  std::vector<uint64_t> starts, ends;
  bool busy = false;
  uint64_t next = 0;

  void poll(Testbench &tb) {
    if (tb.now() < next) return;
    next = tb.now() + 4;
    const bool now = tb.apb_read(MRS_REG_STATUS) & (1u << 4);
    if (now && !busy) starts.push_back(tb.now());
    if (!now && busy) ends.push_back(tb.now());
    busy = now;
  }
};

// Bring up after a reset with table 5 alone. The frames of the case make no
// two-target request, so table 6 is never read.
void bring_up_after_reset(Testbench &tb, const Scene &scene) {
  bring_up(tb, scene, 10, 0, true, false);
  tb.apb_write(MRS_REG_CTRL, 2, 0);
  tb.write_table(MRS_TBL_DIRECTION, 0, scene.large.at(MRS_TBL_DIRECTION), 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
}

// Frames 0 and 1 from the preloaded cubes, with the detection stage of frame 1
// timed. Frame 0 finds no kept map and frame 1 uses the map of frame 0.
uint64_t velocity_pair(Testbench &tb, const Scene &scene, VelocityTally &total) {
  const uint32_t done = tb.frames_done();
  DetectWatch watch;
  stream_frame(tb, scene, 0);
  stream_frame(tb, scene, 1);
  tb.run_until(
      [&] {
        watch.poll(tb);
        return tb.frames_done() >= done + 2;
      },
      20000000, "frames 0 and 1");
  drain_ring(tb);
  const auto expect = velocity_expectations(tb, scene, 2);
  total.add(check_velocity_run(tb, scene, 2, expect));
  for (uint32_t k = 0; k < 2; k++)
    check(tb, mrs_model_frame_requests(tb.model(), k) == 0,
          "frame " + std::to_string(k) + " made no two-target request");
  if (watch.starts.size() < 2 || watch.ends.size() < 2) {
    tb.fail("detection stage of frame 1 not seen in STATUS");
    return 0;
  }
  return watch.ends[1] - watch.starts[1];
}

// rst_n alone in the middle of the disambiguation pass and in the middle of the
// dilation pass of frame 3, each followed by an access in the first cycle after
// the reset and a new sequence whose first frame finds no kept map. The passes
// are placed from the detection stage of frame 1, which frame 3 repeats: the
// CFAR pass first, then 2K + 1 cycles for each detection, then N_r x 128 cycles
// of dilation.
void test_resets_vel(Testbench &tb, const Scene &scene) {
  if (!preload_cubes(tb, scene)) return;
  bring_up(tb, scene, 10);
  VelocityTally total;
  const uint64_t stage = velocity_pair(tb, scene, total);
  const auto cfg = scene_config(scene, 0);
  const uint32_t k_max = (scene_register(scene, 0, MRS_REG_VEL_CTRL, 0x0F00) >> 8) & 0xF;
  const uint32_t detections = static_cast<uint32_t>(velocity_frame(tb, 1).records.size());
  const uint64_t dilation = uint64_t(cfg[MRS_CFG_N_RANGE]) * 128;
  const uint64_t disambiguation = uint64_t(detections) * (2 * k_max + 1);
  std::printf("detection stage of frame 1: %" PRIu64 " cycles for %u detections, %" PRIu64
              " of disambiguation and %" PRIu64 " of dilation\n",
              stage, detections, disambiguation, dilation);
  check(tb, stage > disambiguation + dilation,
        "detection stage longer than its disambiguation and dilation passes");
  const uint64_t cfar = stage - disambiguation - dilation;

  struct Case {
    const char *name;
    uint64_t offset;
  };
  const Case cases[] = {{"the disambiguation pass", cfar + disambiguation / 2},
                        {"the dilation pass", cfar + disambiguation + dilation / 2}};
  for (const Case &item : cases) {
    std::printf("reset case: rst_n in the middle of %s of frame 3, %" PRIu64
                " cycles into its detection stage\n", item.name, item.offset);
    DetectWatch watch;
    stream_frame(tb, scene, 2);
    stream_frame(tb, scene, 3);
    tb.run_until(
        [&] {
          watch.poll(tb);
          return watch.starts.size() >= 2;
        },
        20000000, "detection stage of frame 3");
    const uint64_t start = watch.starts[1];
    tb.run_until([&] { return tb.now() + 3 >= start + item.offset; }, 1000000, "reset point");
    check(tb, tb.apb_read(MRS_REG_STATUS, 0) & (1u << 4),
          "detection stage still running at cycle " + std::to_string(tb.now() - start) + " of it");
    tb.clear_stream();
    tb.reset_block(2, false, true);

    // Read VEL_CTRL from the first cycle with the resets high. The read is decided
    // in the first cycle after the reset, on the reset value.
    const uint64_t access = tb.now();
    const uint32_t ctrl = tb.apb_read_checked(MRS_REG_VEL_CTRL);
    check(tb, ctrl == 0x0F00 && tb.now() == access + 3,
          "VEL_CTRL read set up in the first cycle with the resets high completes " +
              std::to_string(tb.now() - access) + " cycles later with 0x0F00");
    uint32_t tag_frame = 0, tag_rows = 0;
    check(tb, !mrs_model_vel_tag(tb.model(), &tag_frame, &tag_rows), "the model's kept map tag cleared");

    // Start a new sequence, frame 0 without a kept map and frame 1 with the map of frame 0
    bring_up_after_reset(tb, scene);
    const uint64_t again = velocity_pair(tb, scene, total);
    std::printf("detection stage of frame 1 after the reset: %" PRIu64 " cycles (%" PRIu64
                " before)\n", again, stage);
  }
  ring_totals(tb);
  report_velocity(total);
  check_resolution(tb, total, 0.8);
  quiet_checks(tb);
}

// Full-size latency runs with velocity disambiguation on. Frame 0 has the
// feature off and frame 2 repeats its cube with the feature on, so the two
// detection stages give the time of both passes. Frame 1 keeps the map that
// frame 2 reads, and the frame-done interrupt of frames 0 and 1 is cleared
// before frame 2 ends.
void latency_vel(Testbench &tb, const Scene &scene, bool at_cap) {
  if (!preload_cubes(tb, scene)) return;
  bring_up(tb, scene, 13);
  tb.apb_write(MRS_REG_IRQ_ENABLE, 1u << MRS_IRQ_FRAME_DONE, 0);
  DetectWatch watch;
  auto watched = [&](const std::function<bool()> &done) {
    return [&, done] {
      watch.poll(tb);
      return done();
    };
  };

  // Stream the three frames, the configuration of frames 1 and 2 committed once frame 0 is admitted
  stream_frame(tb, scene, 0);
  tb.run_until(watched([&] {
                 return mrs_model_frame_count(tb.model()) >= 1 && !(tb.apb_read(MRS_REG_STATUS) & 2);
               }),
               5000000, "frame 0 admitted");
  tb.write_config(scene.configs.at(scene.frames.at(1).config));
  tb.commit(0);
  stream_frame(tb, scene, 1);
  stream_frame(tb, scene, 2);
  tb.run_until(watched([&] { return tb.frames_done() >= 2; }), 40000000, "frames 0 and 1");

  // Clear the frame-done bit only once CNT_FRAMES_DONE counts frame 1, which
  // the same event sets. The bit of frame 0 keeps irq high, so waiting for irq
  // let the clear come in the few cycles between the harness counting frame 1's
  // summary response and the block setting the bit again.
  tb.run_until(watched([&] { return tb.apb_read(MRS_REG_CNT_FRAMES_DONE) >= 2; }), 100000,
               "frame-done event of frame 1");
  tb.apb_write(MRS_REG_IRQ_STATUS, 1u << MRS_IRQ_FRAME_DONE, 0);
  tb.run(4);
  check(tb, !tb.irq(), "frame-done interrupt of frames 0 and 1 cleared");
  tb.run_until(watched([&] { return tb.stream_idle(); }), 40000000, "stream sent");
  const uint64_t last_sample = tb.last_beat_time;
  check(tb, tb.frames_done() == 2, "frame 2 still running after its last input sample");

  // Time frame 2 from its last input sample
  tb.run_until(watched([&] { return tb.frames_done() >= 3; }), 20000000, "frame 2 summary");
  const uint64_t summary = tb.last_summary_time;
  tb.run_until([&] { return tb.irq(); }, 100000, "interrupt");
  const uint64_t interrupt = tb.now();
  drain_ring(tb);
  ring_totals(tb);

  // Check the velocity fields of all three frames against the rules
  const auto expect = velocity_expectations(tb, scene, 3);
  for (uint32_t k = 0; k < 3; k++) {
    check(tb, frame_vel(tb, k) == expect[k].on,
          "frame " + std::to_string(k) + " admitted with the feature " + (expect[k].on ? "on" : "off"));
    check_velocity_fields(tb, scene, k, expect[k]);
  }
  check(tb, !expect[0].on && expect[1].on && !expect[1].usable && expect[2].on && expect[2].usable,
        "frame 1 finds no kept map after frame 0, frame 2 uses the map of frame 1");

  // Match every cell of the scene to the record of frame 2 in it
  const VelocityFrame entries = velocity_frame(tb, 2);
  std::map<std::pair<uint32_t, uint32_t>, const std::array<uint32_t, 8> *> by_cell;
  for (const auto &words : entries.records) by_cell[{record_range(words), record_doppler(words)}] = &words;
  VelocityTally tally;
  for (const auto &words : entries.records) {
    const VelocityFields fields = record_velocity(words.data());
    tally.records++;
    tally.resolved += fields.resolved;
    tally.weak += fields.weak;
    tally.rotated += fields.resolved && fields.k != 0;
    tally.no_candidate += !fields.resolved && !fields.weak;
    if (fields.resolved) {
      tally.k_low = std::min(tally.k_low, fields.k);
      tally.k_high = std::max(tally.k_high, fields.k);
    }
  }
  for (const VelocityTarget &target : scene.velocity) {
    if (target.frame != 2) continue;
    tally.targets++;
    const int32_t big_d = static_cast<int32_t>(std::lround(target.doppler));
    const auto found = by_cell.find({static_cast<uint32_t>(std::lround(target.range)),
                                     static_cast<uint32_t>(((big_d % 128) + 128) % 128)});
    if (found == by_cell.end()) {
      tally.missing++;
      continue;
    }
    const auto &words = *found->second;
    TargetOutcome outcome;
    outcome.target = target;
    outcome.found = true;
    outcome.fields = record_velocity(words.data());
    outcome.k_true = (big_d - outcome.fields.folded) / 128;
    outcome.count = (words[1] >> 16) & 3;
    outcome.failed = (record_flags(words) & 2) != 0;
    outcome.az = words[2] & 0xFF;
    outcome.az2 = (words[2] >> 16) & 0xFF;
    if (outcome.fields.resolved && outcome.fields.k == outcome.k_true) {
      tally.right++;
      tally.az_checked += !outcome.failed;
      tally.az_right += !outcome.failed && azimuth_right(outcome);
    } else if (outcome.fields.resolved) {
      tally.wrong++;
    } else if (outcome.fields.weak) {
      tally.weak_targets++;
    } else {
      tally.unresolved++;
    }
  }
  report_velocity(tally);
  const VelocitySummary flags = summary_velocity(entries.summary_words.data());
  check(tb, flags.on && !flags.no_map, "frame 2 summary has flag 11 and not flag 12");
  check(tb, tally.records == MRS_DET_MAX && 2 * tally.resolved > tally.records,
        std::to_string(tally.resolved) + " of " + std::to_string(tally.records) +
            " records of frame 2 resolved, most of them");

  // Count only the cells with a record, since an overflow drops the others
  const uint32_t kept = tally.targets - tally.missing;
  check(tb, kept > 0 && 2 * tally.right > kept,
        std::to_string(tally.right) + " of " + std::to_string(kept) +
            " scene cells with a record resolved with their own k, " + std::to_string(tally.wrong) +
            " with another");

  // Detection stages of the three frames
  const uint32_t k_max = (scene_register(scene, 1, MRS_REG_VEL_CTRL, 0x0F00) >> 8) & 0xF;
  const uint64_t dilation = uint64_t(scene_config(scene, 1)[MRS_CFG_N_RANGE]) * 128;
  const uint64_t disambiguation = uint64_t(tally.records) * (2 * k_max + 1);
  if (watch.starts.size() < 3 || watch.ends.size() < 3) {
    tb.fail("detection stages of frames 0 to 2 not seen in STATUS");
  } else {
    uint64_t stage[3];
    for (uint32_t k = 0; k < 3; k++) stage[k] = watch.ends[k] - watch.starts[k];
    std::printf("detection stage: frame 0 (feature off) %" PRIu64 " cycles, frame 1 (no kept map) %" PRIu64
                ", frame 2 %" PRIu64 "\n", stage[0], stage[1], stage[2]);
    std::printf("detection stage: the two passes add %" PRId64 " cycles to frame 2, against %" PRIu64
                " of disambiguation and %" PRIu64 " of dilation\n",
                int64_t(stage[2]) - int64_t(stage[0]), disambiguation, dilation);
    // Allow 16 cycles for the polling of STATUS at both edges of both stages
    check(tb, stage[2] + 16 >= stage[0] + disambiguation + dilation,
          "detection stage of frame 2 longer than that of frame 0 by both passes");
  }

  // Request cap and list overflow of frame 2
  const uint32_t requests = mrs_model_frame_requests(tb.model(), 2);
  const uint32_t *words = entries.summary_words.data();
  std::printf("frame 2: detections %u, kept %u, dropped %u\n", words[1] >> 16, words[1] & 0x1FFF,
              words[2] & 0xFFFF);
  if (at_cap) {
    uint32_t wanted = 0, capped = 0;
    for (const auto &record : entries.records) {
      wanted += ((record[1] >> 26) & 1) | ((record[1] >> 27) & 1);
      capped += (record[1] >> 27) & 1;
    }
    const uint32_t cap = scene_config(scene, 1)[MRS_CFG_DML_REQ_CAP] & 0x1FFF;
    std::printf("request cap %u: %u records wanted two targets, %u requested, %u refused by the cap\n",
                cap, wanted, requests, capped);
    check(tb, (words[1] >> 16) > MRS_DET_MAX && (words[1] & 0x1FFF) == MRS_DET_MAX,
          "frame 2 list overflow with " + std::to_string(MRS_DET_MAX) + " detections kept");
    check(tb, wanted > cap && requests == cap && capped == wanted - cap,
          "more records wanted two targets than the cap allows, and the cap was reached");
    check(tb, ((words[3] >> 16) & 0x60) == 0x60, "summary flags list overflow and request cap");
  }

  std::printf("latency: last input sample at cycle %" PRIu64 ", last record and summary at %" PRIu64
              ", interrupt at %" PRIu64 "\n", last_sample, summary, interrupt);
  std::printf("latency: %" PRIu64 " cycles to the interrupt (target 5,000,000), %zu records, "
              "%u two-target requests, %u resolved\n", interrupt - last_sample, entries.records.size(),
              requests, tally.resolved);
  check(tb, summary - last_sample <= 5000000 && interrupt - last_sample <= 5000000,
        "last record and interrupt within 5,000,000 cycles");
  quiet_checks(tb);
}

void test_latency_vel(Testbench &tb, const Scene &scene) { latency_vel(tb, scene, false); }
void test_latency_cap_vel(Testbench &tb, const Scene &scene) { latency_vel(tb, scene, true); }

}  // namespace

// Injected-tone self-test, in mrs_top_tone.cpp
namespace mrs_tone {
void test_generated(Testbench &tb, const Scene &scene, const std::string &dir);
void test_frames(Testbench &tb, const Scene &scene, const std::string &dir);
void test_add(Testbench &tb, const Scene &scene, const std::string &dir);
void test_command(Testbench &tb, const Scene &scene, const std::string &dir);
void test_notmade(Testbench &tb, const Scene &scene, const std::string &dir);
void test_fail(Testbench &tb, const Scene &scene, const std::string &dir);
void test_resets(Testbench &tb, const Scene &scene, const std::string &dir);
void test_commit(Testbench &tb, const Scene &scene, const std::string &dir);
void test_latency(Testbench &tb, const Scene &scene, const std::string &dir);
void test_latency_add(Testbench &tb, const Scene &scene, const std::string &dir);
}  // namespace mrs_tone

// Self-test fault detection, in mrs_top_selftest.cpp
namespace mrs_selftest {
void test_selftest(Testbench &tb, const Scene &scene, const std::string &dir, int argc, char **argv);
}  // namespace mrs_selftest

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
  scene_dir = dir;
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
      {"vel_frames", test_vel_frames},     {"vel_abort", test_vel_abort},
      {"vel_switch", test_vel_switch},     {"vel_commit", test_vel_commit},
      {"vel_strong", test_vel_strong},     {"vel_alias", test_vel_alias},
      {"vel_overflow", test_vel_overflow}, {"resets_vel", test_resets_vel},
      {"latency_vel", test_latency_vel},   {"latency_vel_bfp", test_latency_vel},
      {"latency_cap_vel", test_latency_cap_vel},
      {"tone_gen", [](Testbench &tb, const Scene &s) { mrs_tone::test_generated(tb, s, scene_dir); }},
      {"tone_ddm", [](Testbench &tb, const Scene &s) { mrs_tone::test_generated(tb, s, scene_dir); }},
      {"tone_dmle", [](Testbench &tb, const Scene &s) { mrs_tone::test_generated(tb, s, scene_dir); }},
      {"tone_vel", [](Testbench &tb, const Scene &s) { mrs_tone::test_generated(tb, s, scene_dir); }},
      {"tone_add", [](Testbench &tb, const Scene &s) { mrs_tone::test_add(tb, s, scene_dir); }},
      {"tone_command", [](Testbench &tb, const Scene &s) { mrs_tone::test_command(tb, s, scene_dir); }},
      {"tone_notmade", [](Testbench &tb, const Scene &s) { mrs_tone::test_notmade(tb, s, scene_dir); }},
      {"tone_fail", [](Testbench &tb, const Scene &s) { mrs_tone::test_fail(tb, s, scene_dir); }},
      {"tone_resets", [](Testbench &tb, const Scene &s) { mrs_tone::test_resets(tb, s, scene_dir); }},
      {"tone_commit", [](Testbench &tb, const Scene &s) { mrs_tone::test_commit(tb, s, scene_dir); }},
      {"tone_frames", [](Testbench &tb, const Scene &s) { mrs_tone::test_frames(tb, s, scene_dir); }},
      {"latency_tone", [](Testbench &tb, const Scene &s) { mrs_tone::test_latency(tb, s, scene_dir); }},
      {"latency_add", [](Testbench &tb, const Scene &s) { mrs_tone::test_latency_add(tb, s, scene_dir); }},
      {"selftest", [&](Testbench &tb, const Scene &s) { mrs_selftest::test_selftest(tb, s, scene_dir, argc, argv); }},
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
