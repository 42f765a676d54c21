// Injected-tone self-test at the top level

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "mrs_tb.h"

namespace mrs_tone {

using mrs_tb::Beat;
using mrs_tb::Scene;
using mrs_tb::Testbench;
using mrs_tb::VelocityFields;
using mrs_tb::record_velocity;

namespace {

using Config = std::vector<std::pair<uint32_t, uint32_t>>;
using Words = std::array<uint32_t, 8>;

// Self-test registers
const uint32_t kSttStatus = 0x0C0;
const uint32_t kSttSig[3] = {0x0C4, 0x0C8, 0x0CC};
const uint32_t kToneCtrl = 0x184;
const uint32_t kToneAlpha = 0x188;
const uint32_t kToneBeta = 0x18C;
const uint32_t kToneSeed = 0x190;
const uint32_t kCheckCell = 0x194;
const uint32_t kCheckAngle = 0x198;
const uint32_t kSigCtrl = 0x19C;
const uint32_t kSigExpect[3] = {0x1A0, 0x1A4, 0x1A8};
const uint32_t kToneTable = 10;

const uint32_t kCtrlCommit = 1;
const uint32_t kCtrlHold = 2;
const uint32_t kCtrlSelftest = 4;
const uint32_t kIrqFrameDone = 1u << 1;
const uint32_t kIrqSelftest = 1u << 5;
const uint32_t kStatusArmed = 1u << 1;
const uint32_t kStatusAngleBusy = 1u << 5;
const uint64_t kRingBase = 0x20000000;
const uint64_t kFrameLimit = 20000000;

const char *const kSigNames[3] = {"range-cube", "Doppler-cube", "records"};

// Outcome codes of the summary and STT_STATUS
enum Outcome : uint32_t { kOff = 0, kPassed = 1, kFailed = 2, kAborted = 3, kDropped = 4 };

void check(Testbench &tb, bool condition, const std::string &message) {
  if (condition)
    std::printf("  ok: %s\n", message.c_str());
  else
    tb.fail(message);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// Scene additions of mrs_tone_scene.py

struct ToneCell {
  uint32_t tables = 0, range = 0, doppler = 0;
  int32_t k = 0;
  double az = 0;
  bool pair = false, el_pair = false;
};

struct Step {
  bool generated;
  uint32_t frame;  // scene frame of a stream step
  uint32_t config;
  uint32_t seed;
};

struct Reference {
  uint32_t config, seed, argmax;
  bool two;
  uint32_t a, c;
};

struct ToneScene {
  std::map<uint32_t, ToneCell> cells;
  std::vector<Step> plan;
  std::vector<Reference> references;

  bool load(const std::string &dir) {
    std::ifstream file(dir + "/tone.txt");
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
      std::istringstream fields(line);
      std::string kind, key;
      fields >> kind;
      if (kind == "config") {
        uint32_t index;
        ToneCell cell;
        int pair, el_pair;
        fields >> index >> key >> cell.tables >> key >> cell.range >> key >> cell.doppler >> key >>
            cell.k >> key >> cell.az >> key >> pair >> key >> el_pair;
        cell.pair = pair != 0;
        cell.el_pair = el_pair != 0;
        cells[index] = cell;
      } else if (kind == "plan") {
        Step step{};
        fields >> key;
        step.generated = key == "generated";
        if (step.generated)
          fields >> step.config >> std::hex >> step.seed;
        else
          fields >> step.frame >> step.config;
        plan.push_back(step);
      } else if (kind == "reference") {
        Reference item{};
        int two;
        fields >> item.config >> std::hex >> item.seed >> std::dec >> item.argmax >> two >> item.a >>
            item.c;
        item.two = two != 0;
        references.push_back(item);
      }
    }
    return !cells.empty();
  }
};

uint32_t config_value(const Config &config, uint32_t addr, uint32_t fallback = 0) {
  for (const auto &entry : config)
    if (entry.first == addr) return entry.second;
  return fallback;
}

void set_value(Config &config, uint32_t addr, uint32_t value) {
  for (auto &entry : config)
    if (entry.first == addr) {
      entry.second = value;
      return;
    }
  config.emplace_back(addr, value);
}

// Bring-up, mirrored for a model instance that runs ahead

struct Setup {
  uint32_t ring_log = 10;
  std::array<int, 2> loaded{{-1, -1}};
};

void load_set(Testbench &tb, const Scene &scene, Setup &setup, uint32_t scene_set, uint32_t set) {
  for (const auto &table : scene.sets.at(scene_set)) tb.write_table(table.first, set, table.second, 0);
  setup.loaded[set] = static_cast<int>(scene_set);
}

void load_large(Testbench &tb, const Scene &scene) {
  tb.apb_write(MRS_REG_CTRL, kCtrlHold, 0);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_STATUS) & kStatusAngleBusy); }, 2000000,
               "angle stage idle");
  for (const auto &table : scene.large) tb.write_table(table.first, 0, table.second, 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
}

void bring_up(Testbench &tb, const Scene &scene, Setup &setup, uint32_t ring_log, bool large) {
  std::printf("bring-up: ring of %u entries, %zu table sets in the scene\n", 1u << ring_log,
              scene.sets.size());
  setup.ring_log = ring_log;
  setup.loaded = {{-1, -1}};

  // Give the long register sequences before the first AXI transfer room under the watchdog
  tb.settings().watchdog = std::max<uint64_t>(tb.settings().watchdog, 1000000);
  tb.setup_ring(kRingBase, ring_log);
  tb.apb_write(MRS_REG_IRQ_ENABLE, 0x3F, 0);
  tb.apb_write(MRS_REG_COAL_COUNT, 8, 0);
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 4000, 0);
  for (uint32_t set = 0; set < scene.sets.size() && set < 2; set++) load_set(tb, scene, setup, set, set);
  if (large) load_large(tb, scene);
}

void model_table(mrs_model *model, uint32_t id, uint32_t set, const std::vector<uint32_t> &words) {
  mrs_model_apb_write(model, MRS_REG_TBL_SEL, id | (set << 8), 0xF);
  mrs_model_apb_write(model, MRS_REG_TBL_INDEX, 0, 0xF);
  for (uint32_t word : words) mrs_model_apb_write(model, MRS_REG_TBL_DATA, word, 0xF);
}

// Signatures of the generated frame of a configuration, from a fresh model
// instance with the same tables. The records signature leaves out the frame
// and seq fields, so frame 0 of that instance stands for any frame.
bool signatures_ahead(const Scene &scene, const Setup &setup, const Config &config, uint32_t *sig) {
  mrs_model *model = mrs_model_new();
  mrs_model_apb_write(model, MRS_REG_RING_BASE_LO, static_cast<uint32_t>(kRingBase), 0xF);
  mrs_model_apb_write(model, MRS_REG_RING_BASE_HI, static_cast<uint32_t>(kRingBase >> 32), 0xF);
  mrs_model_apb_write(model, MRS_REG_RING_SIZE, setup.ring_log, 0xF);
  for (uint32_t set = 0; set < 2; set++) {
    if (setup.loaded[set] < 0) continue;
    for (const auto &table : scene.sets.at(setup.loaded[set]))
      model_table(model, table.first, set, table.second);
  }
  mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlHold, 0xF);
  for (const auto &table : scene.large) model_table(model, table.first, 0, table.second);
  mrs_model_apb_write(model, MRS_REG_CTRL, 0, 0xF);
  for (const auto &entry : config) mrs_model_apb_write(model, entry.first, entry.second, 0xF);
  const int refused = mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlCommit, 0xF);
  mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlSelftest, 0xF);
  const int found = !refused && mrs_model_frame_signatures(model, 0, sig);
  mrs_model_free(model);
  return found;
}

void request_selftest(Testbench &tb) { tb.apb_write(MRS_REG_CTRL, kCtrlSelftest, 0); }

bool wait_summaries(Testbench &tb, uint32_t count, uint64_t limit = kFrameLimit) {
  return tb.run_until([&] { return tb.frames_done() >= count; }, limit, "frame summaries");
}

void drain(Testbench &tb) {
  tb.run_until([&] { return tb.stream_idle() && tb.ring_idle(); }, 2000000, "ring drained");
  tb.consume();
}

// Ring entries of one frame

struct Frame {
  std::vector<Words> records;
  bool summary = false;
  Words words{};
  uint32_t flags() const { return words[3] >> 16; }
  uint32_t sig(int k) const { return (words[6] >> (16 + 2 * k)) & 3; }
  uint32_t cell() const { return (words[6] >> 24) & 7; }
  bool aborted() const { return flags() & 1; }
  bool tone() const { return (flags() >> 13) & 1; }
  bool generated() const { return (flags() >> 14) & 1; }
  bool failed() const { return (flags() >> 15) & 1; }
};

Frame frame_entries(const Testbench &tb, uint32_t frame) {
  Frame result;
  for (const auto &entry : tb.entries()) {
    if ((entry.words[0] & 0xFFFF) != frame) continue;
    if ((entry.words[0] >> 30) == 1) result.records.push_back(entry.words);
    if ((entry.words[0] >> 30) == 2) {
      result.summary = true;
      result.words = entry.words;
    }
  }
  return result;
}

uint32_t record_range(const Words &words) { return words[1] & 0xFF; }
uint32_t record_doppler(const Words &words) { return (words[1] >> 8) & 0x7F; }
uint32_t record_count(const Words &words) { return (words[1] >> 16) & 3; }
uint32_t record_flags(const Words &words) { return words[1] >> 24; }
uint32_t record_az(const Words &words) { return words[2] & 0xFF; }
uint32_t record_az2(const Words &words) { return (words[2] >> 16) & 0xFF; }
uint32_t record_beam_snr(const Words &words) { return (words[3] >> 16) & 0x1FF; }
uint32_t record_cfar_snr(const Words &words) { return words[4] & 0x1FF; }
uint32_t record_rotation(const Words &words) { return (words[5] >> 16) & 0xF; }
uint32_t record_el_count(const Words &words) { return words[6] & 3; }
bool record_generated(const Words &words) { return words[7] & 1; }

const Words *tone_record(const Frame &frame, const ToneCell &cell) {
  for (const auto &words : frame.records)
    if (record_range(words) == cell.range && record_doppler(words) == cell.doppler) return &words;
  return nullptr;
}

std::string describe(const Words &words) {
  char text[160];
  std::snprintf(text, sizeof text,
                "range %u doppler %u count %u az %u az2 %u beam_snr %u flags 0x%02x el_count %u",
                record_range(words), record_doppler(words), record_count(words), record_az(words),
                record_az2(words), record_beam_snr(words), record_flags(words),
                record_el_count(words));
  return text;
}

bool frame_config(Testbench &tb, uint32_t frame, uint32_t *cfg) {
  return mrs_model_frame_config(tb.model(), frame, cfg) != 0;
}

bool frame_vel(Testbench &tb, uint32_t frame) {
  uint32_t vel[MRS_VEL_WORDS] = {};
  return mrs_model_frame_vel_config(tb.model(), frame, vel) && (vel[MRS_VEL_CTRL] & 1);
}

// Checks of one frame with the tone on

struct Expected {
  uint32_t sig[3];
  uint32_t cell;
  bool generated;
};

std::string outcome_text(const uint32_t *sig, uint32_t cell) {
  return "signatures " + std::to_string(sig[0]) + " " + std::to_string(sig[1]) + " " +
         std::to_string(sig[2]) + ", cell check " + std::to_string(cell);
}

// Summary outcomes, STT registers and the interrupt, read at a quiet point right
// after the frame, so that no later frame with the tone on has replaced them
void check_outcomes(Testbench &tb, uint32_t frame, const Expected &expected,
                    const uint32_t *signatures = nullptr) {
  const Frame entries = frame_entries(tb, frame);
  const std::string name = "frame " + std::to_string(frame);
  if (!entries.summary) {
    tb.fail(name + ": no summary taken from the ring");
    return;
  }
  const uint32_t seen[3] = {entries.sig(0), entries.sig(1), entries.sig(2)};
  const bool failed = expected.cell == kFailed || expected.sig[0] == kFailed ||
                      expected.sig[1] == kFailed || expected.sig[2] == kFailed;
  check(tb, entries.tone() && entries.generated() == expected.generated && entries.failed() == failed,
        name + ": summary flags 13, 14 and 15 are 1, " + std::to_string(expected.generated) + " and " +
            std::to_string(failed));
  check(tb,
        std::equal(seen, seen + 3, expected.sig) && entries.cell() == expected.cell,
        name + ": summary " + outcome_text(seen, entries.cell()) + ", expected " +
            outcome_text(expected.sig, expected.cell));

  // STT registers against the model and the summary
  const uint32_t status = tb.apb_read_checked(kSttStatus);
  const uint32_t stt_sig[3] = {(status >> 16) & 3, (status >> 18) & 3, (status >> 20) & 3};
  check(tb,
        (status & 0xFFFF) == frame && std::equal(stt_sig, stt_sig + 3, seen) &&
            ((status >> 24) & 7) == entries.cell() &&
            ((status >> 27) & 1) == uint32_t(expected.generated) && ((status >> 28) & 1) == uint32_t(failed),
        name + ": STT_STATUS " + hex(status) + " holds the frame and its outcomes");
  uint32_t values[3];
  for (int k = 0; k < 3; k++) values[k] = tb.apb_read_checked(kSttSig[k]);
  if (signatures) {
    bool same = true;
    for (int k = 0; k < 3; k++) same = same && values[k] == signatures[k];
    check(tb, same,
          name + ": STT_SIG " + hex(values[0]) + " " + hex(values[1]) + " " + hex(values[2]) +
              " equal the signatures of the model run ahead");
  }

  // SELFTEST interrupt only for a failed check; clear it for the next frame
  const uint32_t irq = tb.apb_read(MRS_REG_IRQ_STATUS, 0);
  const uint32_t model_irq = mrs_model_register(tb.model(), MRS_REG_IRQ_STATUS);
  check(tb, bool(irq & kIrqSelftest) == failed && (irq & kIrqSelftest) == (model_irq & kIrqSelftest),
        name + ": IRQ_STATUS.SELFTEST " + std::to_string((irq >> 5) & 1) + ", model " +
            std::to_string((model_irq >> 5) & 1));
  if (irq & kIrqSelftest) tb.apb_write(MRS_REG_IRQ_STATUS, kIrqSelftest, 0);
}

// Generated flag on every record of a generated frame and on none of a stream frame
void check_generated_flags(Testbench &tb, uint32_t first, uint32_t last) {
  uint32_t records = 0, wrong = 0, generated_frames = 0;
  for (uint32_t frame = first; frame <= last; frame++) {
    const Frame entries = frame_entries(tb, frame);
    if (!entries.summary) continue;
    generated_frames += entries.generated();
    for (const auto &words : entries.records) {
      records++;
      wrong += record_generated(words) != entries.generated();
    }
  }
  check(tb, wrong == 0,
        "generated flag on the " + std::to_string(records) + " records of frames " +
            std::to_string(first) + " to " + std::to_string(last) + " follows summary flag 14 (" +
            std::to_string(generated_frames) + " generated frames, " + std::to_string(wrong) +
            " records wrong)");
}

// The record of the tone cell, with the fields that its mode gives it
void check_tone_record(Testbench &tb, uint32_t frame, const ToneCell &cell, bool needed) {
  const Frame entries = frame_entries(tb, frame);
  const Words *words = tone_record(entries, cell);
  const std::string name = "frame " + std::to_string(frame);
  if (!words) {
    if (needed) tb.fail(name + ": no record at the tone cell");
    return;
  }
  std::printf("  %s tone record: %s\n", name.c_str(), describe(*words).c_str());
  uint32_t cfg[MRS_CFG_WORDS] = {};
  frame_config(tb, frame, cfg);
  if (frame_vel(tb, frame)) {
    const VelocityFields vel = record_velocity(words->data());
    check(tb, vel.resolved && !vel.weak && vel.k == cell.k && vel.doppler_full == vel.folded + 128 * cell.k,
          name + ": tone record resolved with k " + std::to_string(vel.k) + ", CHECK_CELL.K " +
              std::to_string(cell.k) + ", doppler_full " + std::to_string(vel.doppler_full));
  }
  if (cfg[MRS_CFG_MIMO_MODE] & 1)
    check(tb, record_rotation(*words) == uint32_t(cell.k),
          name + ": DDM rotation " + std::to_string(record_rotation(*words)) + ", sub-band " +
              std::to_string(cell.k));
  if (cell.el_pair)
    check(tb, record_el_count(*words) == 2,
          name + ": elevation DML finds the pair of the column (el_count " +
              std::to_string(record_el_count(*words)) + ")");
}

// Other records of a generated frame with velocity disambiguation are unresolved
void check_generated_velocity(Testbench &tb, uint32_t frame, const ToneCell &cell) {
  const Frame entries = frame_entries(tb, frame);
  uint32_t others = 0, resolved = 0;
  for (const auto &words : entries.records) {
    if (record_range(words) == cell.range && record_doppler(words) == cell.doppler) continue;
    const VelocityFields vel = record_velocity(words.data());
    others++;
    resolved += vel.resolved || vel.weak || vel.k != 0;
  }
  const bool no_map = (entries.flags() >> 12) & 1;
  check(tb, resolved == 0 && no_map,
        "frame " + std::to_string(frame) + ": " + std::to_string(others) +
            " other records unresolved, summary flag 12 set");
}

void quiet_checks(Testbench &tb) {
  std::printf("registers at a quiet point\n");
  tb.check_registers_against_model(
      {MRS_REG_CNT_FRAMES, MRS_REG_CNT_ABORTS, MRS_REG_CNT_DISCARD, MRS_REG_CNT_LINES,
       MRS_REG_CNT_RANGE_SAT, MRS_REG_CNT_DOPPLER_SAT, MRS_REG_CNT_FRAMES_DONE, MRS_REG_CLIP_FLAGS,
       MRS_REG_ERR_STATUS, MRS_REG_FRAME_NEXT, MRS_REG_RING_HEAD, kSttStatus, kSttSig[0], kSttSig[1],
       kSttSig[2]});
  const uint32_t irq = tb.apb_read(MRS_REG_IRQ_STATUS, 0);
  const uint32_t model_irq = mrs_model_register(tb.model(), MRS_REG_IRQ_STATUS);
  check(tb, (irq & 0x2E) == (model_irq & 0x2E),
        "IRQ_STATUS frame-done, abort, error and self-test bits " + hex(irq & 0x2E) + ", model " +
            hex(model_irq & 0x2E));
  const uint32_t entries = mrs_model_entry_count(tb.model());
  check(tb, tb.entries_consumed() == entries,
        std::to_string(tb.entries_consumed()) + " of " + std::to_string(entries) +
            " ring entries consumed, " + std::to_string(tb.records_checked()) +
            " records bit for bit");
}

// One generated frame on a configuration of the scene. The expected signatures
// come from a model instance run ahead; adjust can change the register writes
// before the commit, as the failing cases do.
struct Generated {
  uint32_t frame;
  uint32_t signatures[3];
  Config config;
};

Generated run_generated(Testbench &tb, const Scene &scene, const ToneScene &tone, Setup &setup,
                        uint32_t index, uint32_t seed,
                        const std::function<void(Config &)> &adjust = nullptr) {
  Generated result{};
  const ToneCell &cell = tone.cells.at(index);
  Config config = scene.configs.at(index);
  const uint32_t set = config_value(config, MRS_REG_CFG_BASE + 4 * MRS_CFG_TABLE_SET) & 1;
  if (setup.loaded[set] != int(cell.tables)) {
    std::printf("table set %u takes scene set %u\n", set, cell.tables);
    load_set(tb, scene, setup, cell.tables, set);
  }
  set_value(config, kToneSeed, seed);
  if (!signatures_ahead(scene, setup, config, result.signatures))
    tb.fail("configuration " + std::to_string(index) + ": no signatures from the model run ahead");
  for (int k = 0; k < 3; k++) set_value(config, kSigExpect[k], result.signatures[k]);
  if (adjust) adjust(config);
  tb.write_config(config);
  tb.commit(0);
  result.frame = tb.apb_read(MRS_REG_FRAME_NEXT, 0) & 0xFFFF;
  result.config = config;
  std::printf("generated frame %u: configuration %u, seed %s, signatures %s %s %s\n", result.frame,
              index, hex(seed).c_str(), hex(result.signatures[0]).c_str(),
              hex(result.signatures[1]).c_str(), hex(result.signatures[2]).c_str());
  const uint32_t done = tb.frames_done();
  request_selftest(tb);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_CTRL) & kCtrlSelftest); }, 200000,
               "admission of the generated frame");
  wait_summaries(tb, done + 1);
  drain(tb);
  return result;
}

// Outcomes of a frame whose every check is meant to pass
Expected passing(const Config &config, bool generated) {
  Expected expected{};
  const uint32_t sig_ctrl = config_value(config, kSigCtrl);
  for (int k = 0; k < 3; k++) expected.sig[k] = (sig_ctrl >> k) & 1 ? kPassed : kOff;
  expected.cell = config_value(config, kCheckCell) >> 31 ? kPassed : kOff;
  expected.generated = generated;
  return expected;
}

ToneScene load_tone(Testbench &tb, const std::string &dir) {
  ToneScene tone;
  if (!tone.load(dir)) tb.fail("no tone.txt in " + dir);
  return tone;
}

// Stray beat without a frame start, taken only while no frame is in progress
const Beat kStray{0x0001000200030004ull, 0x0000, 1};

}  // namespace

// Generated frames of every configuration of the scene, one at a time, with
// every signature compare and the cell check passing
void test_generated(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  Setup setup;
  bring_up(tb, scene, setup, 10, true);
  uint32_t first = ~0u, last = 0;
  for (const Step &step : tone.plan) {
    if (!step.generated) continue;
    const Generated run = run_generated(tb, scene, tone, setup, step.config, step.seed);
    first = std::min(first, run.frame);
    last = std::max(last, run.frame);
    check_outcomes(tb, run.frame, passing(run.config, true), run.signatures);
    check_tone_record(tb, run.frame, tone.cells.at(step.config), true);
    if (frame_vel(tb, run.frame)) check_generated_velocity(tb, run.frame, tone.cells.at(step.config));
  }
  check_generated_flags(tb, first, last);
  quiet_checks(tb);
}

// DML1 argmax and pair decisions of generated frames against the double-precision
// DML of the scene generator, over the same samples
void test_frames(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  Setup setup;
  bring_up(tb, scene, setup, 10, true);
  struct Tally {
    uint32_t frames = 0, same = 0, near = 0, agree = 0;
  };
  std::map<std::string, Tally> tallies;
  uint32_t first = ~0u, last = 0;
  for (const Step &step : tone.plan) {
    if (!step.generated) continue;
    const ToneCell &cell = tone.cells.at(step.config);
    const Generated run = run_generated(tb, scene, tone, setup, step.config, step.seed);
    first = std::min(first, run.frame);
    last = std::max(last, run.frame);
    check_outcomes(tb, run.frame, passing(run.config, true), run.signatures);
    const Frame entries = frame_entries(tb, run.frame);
    const Words *words = tone_record(entries, cell);
    const Reference *reference = nullptr;
    for (const Reference &item : tone.references)
      if (item.config == step.config && item.seed == step.seed) reference = &item;
    if (!words || !reference) {
      tb.fail("frame " + std::to_string(run.frame) + ": no tone record or no reference");
      continue;
    }
    const bool off_grid = std::fabs(cell.az - std::floor(cell.az + 0.5)) > 0.01;
    const std::string kind = std::string(cell.pair ? "pair" : "single") + (off_grid ? " off-grid" : " on-grid");
    Tally &tally = tallies[kind];
    tally.frames++;
    const bool two = record_count(*words) == 2;
    if (cell.pair) {
      tally.agree += two == reference->two &&
                     (!two || (record_az(*words) == reference->a && record_az2(*words) == reference->c));
    } else {
      tally.agree += !two && !reference->two;
    }
    const int az = int(record_az(*words));
    if (!two) {
      tally.same += az == int(reference->argmax);
      tally.near += std::abs(az - int(reference->argmax)) <= 1;
    }
    std::printf("  %s: record %s, double precision argmax %u, two %d, pair %u and %u\n",
                kind.c_str(), describe(*words).c_str(), reference->argmax, reference->two,
                reference->a, reference->c);
  }
  std::printf("tone frames against double-precision DML:\n");
  for (const auto &item : tallies) {
    const Tally &tally = item.second;
    std::printf("  %-16s %u frames, one-or-two decision agrees in %u, single argmax equal in %u and "
                "within one step in %u\n",
                item.first.c_str(), tally.frames, tally.agree, tally.same, tally.near);
  }
  check_generated_flags(tb, first, last);
  quiet_checks(tb);
}

// Add mode on an interleaved velocity sequence, with a generated frame between
// stream frames 1 and 2 of the sequence
void test_add(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  const ToneCell &cell = tone.cells.at(0);
  Setup setup;
  bring_up(tb, scene, setup, 10, true);
  tb.write_config(scene.configs.at(0));
  tb.commit(0);

  // Run the plan, stream frames back to back up to each generated frame
  std::map<uint32_t, uint32_t> scene_frame;  // block frame to scene frame
  std::vector<uint32_t> generated;
  uint32_t frame = 0;
  size_t step = 0;
  while (step < tone.plan.size()) {
    const uint32_t done = tb.frames_done();
    uint32_t queued = 0;
    while (step < tone.plan.size() && !tone.plan[step].generated) {
      tb.queue_beats(scene.frames.at(tone.plan[step].frame).beats);
      scene_frame[frame++] = tone.plan[step].frame;
      queued++;
      step++;
    }
    if (queued) {
      wait_summaries(tb, done + queued);
      drain(tb);
      continue;
    }
    std::printf("generated frame %u between stream frames\n", frame);
    request_selftest(tb);
    generated.push_back(frame++);
    wait_summaries(tb, done + 1);
    drain(tb);
    step++;
  }

  // Every frame has the tone cell resolved with CHECK_CELL.K and its check passed
  const Expected stream_expected = passing(scene.configs.at(0), false);
  const Expected generated_expected = passing(scene.configs.at(0), true);
  uint32_t passed = 0;
  for (uint32_t f = 0; f < frame; f++) {
    const Frame entries = frame_entries(tb, f);
    const bool is_generated = std::find(generated.begin(), generated.end(), f) != generated.end();
    const Expected &expected = is_generated ? generated_expected : stream_expected;
    passed += entries.summary && entries.tone() && entries.cell() == kPassed && !entries.failed() &&
              entries.generated() == is_generated;
    check_tone_record(tb, f, cell, true);
    if (f + 1 == frame) check_outcomes(tb, f, expected);
  }
  check(tb, passed == frame,
        std::to_string(passed) + " of " + std::to_string(frame) +
            " frames with the tone on and the cell check passed");
  for (uint32_t f : generated) check_generated_velocity(tb, f, cell);

  // Kept maps: the first stream frame has none, and a generated frame neither
  // uses nor breaks the sequence
  std::string maps;
  bool as_expected = true;
  for (uint32_t f = 0; f < frame; f++) {
    const bool no_map = (frame_entries(tb, f).flags() >> 12) & 1;
    const bool is_generated = std::find(generated.begin(), generated.end(), f) != generated.end();
    as_expected = as_expected && no_map == (f == 0 || is_generated);
    maps += std::string(f ? ", " : "") + std::to_string(no_map);
  }
  check(tb, as_expected, "summary flag 12 of frames 0 to " + std::to_string(frame - 1) + ": " + maps);

  // Targets of the stream frames after the first, with the wrap count of the scene
  for (const auto &item : scene_frame) {
    if (item.second == 0) continue;
    const Frame entries = frame_entries(tb, item.first);
    uint32_t targets = 0, right = 0, wrong = 0, weak = 0, missing = 0;
    for (const auto &target : scene.velocity) {
      if (target.frame != item.second) continue;
      targets++;
      const Words *best = nullptr;
      for (const auto &words : entries.records) {
        const VelocityFields vel = record_velocity(words.data());
        const double folded = std::remainder(target.doppler, 128.0);
        const double distance = std::fabs(std::remainder(vel.folded - folded, 128.0));
        if (std::fabs(record_range(words) - target.range) > 2.5 || distance > 2.5) continue;
        if (!best || record_cfar_snr(words) > record_cfar_snr(*best)) best = &words;
      }
      if (!best) {
        missing++;
        continue;
      }
      const VelocityFields vel = record_velocity(best->data());
      const int32_t k = static_cast<int32_t>(std::lround((target.doppler - vel.folded) / 128.0));
      right += vel.resolved && vel.k == k;
      wrong += vel.resolved && vel.k != k;
      weak += vel.weak;
    }
    const bool after_generated =
        std::find(generated.begin(), generated.end(), item.first - 1) != generated.end();
    std::printf("  frame %u (sequence frame %u): %u targets, %u resolved right, %u wrong, %u weak, "
                "%u without a record\n",
                item.first, item.second, targets, right, wrong, weak, missing);
    // Sixteen loops give Doppler main lobes of 16 bins, so even the right pair of
    // rho and mu leaves some targets weak or one wrap away
    const uint32_t matched = targets - missing;
    if (after_generated)
      check(tb, 2 * right > matched && 4 * wrong <= matched,
            "frame " + std::to_string(item.first) + " after the generated frame resolves " +
                std::to_string(right) + " of " + std::to_string(matched) + " targets (" +
                std::to_string(wrong) + " wrong) with the pair of its stream parity");
  }
  check_generated_flags(tb, 0, frame - 1);
  quiet_checks(tb);
}

// CTRL.SELFTEST before the first commit, while a stream frame streams, while a
// frame start waits with two frames in flight (written twice), and together
// with a commit. A last stream frame leaves the STT registers as they are.
void test_command(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  Setup setup;
  bring_up(tb, scene, setup, 12, true);
  std::vector<bool> generated;

  // Before the first commit the request waits
  Config config = scene.configs.at(0);
  uint32_t signatures[3] = {};
  if (!signatures_ahead(scene, setup, config, signatures)) tb.fail("no signatures from the model run ahead");
  for (int k = 0; k < 3; k++) set_value(config, kSigExpect[k], signatures[k]);
  tb.write_config(config);
  request_selftest(tb);
  tb.run(3000);
  const uint32_t ctrl = tb.apb_read_checked(MRS_REG_CTRL);
  const uint32_t next = tb.apb_read_checked(MRS_REG_FRAME_NEXT);
  check(tb, ctrl == kCtrlSelftest && next == 0,
        "before the first commit the request is pending (CTRL " + hex(ctrl) + ") and no frame admitted");
  uint32_t done = tb.frames_done();
  tb.commit(0);
  wait_summaries(tb, done + 1);
  drain(tb);
  generated.push_back(true);
  check_outcomes(tb, 0, passing(config, true), signatures);

  // While a stream frame streams: the stream frame finishes first
  const auto &beats = scene.frames.at(0).beats;
  const uint64_t start = tb.beats_accepted();
  tb.queue_beats(beats);
  tb.run_until([&] { return tb.beats_accepted() >= start + beats.size() / 2; }, kFrameLimit,
               "half of the stream frame");
  done = tb.frames_done();
  request_selftest(tb);
  const uint32_t pending = tb.apb_read(MRS_REG_CTRL, 0);
  check(tb, pending == kCtrlSelftest, "request pending while frame 1 streams (CTRL " + hex(pending) + ")");
  wait_summaries(tb, done + 2);
  drain(tb);
  generated.push_back(false);
  generated.push_back(true);
  check_outcomes(tb, 2, passing(config, true), signatures);

  // Two frames in flight and a frame start that waits for its slot
  done = tb.frames_done();
  for (uint32_t k = 1; k <= 3; k++) tb.queue_beats(scene.frames.at(k).beats);
  uint32_t stall_start = 0, stall = 0, frame_next = 0;
  bool counting = false;
  uint64_t next_poll = 0;
  tb.run_until(
      [&] {
        if (tb.now() < next_poll) return false;
        next_poll = tb.now() + 32;
        frame_next = tb.apb_read(MRS_REG_FRAME_NEXT);
        stall = tb.apb_read(MRS_REG_CNT_STALL);
        if (frame_next == 5 && !counting) {
          counting = true;
          stall_start = stall;
        }
        return frame_next > 5 || (counting && stall - stall_start >= 200);
      },
      kFrameLimit, "frame 5 waiting for its slot");
  std::printf("frame start waits: FRAME_NEXT %u, CNT_STALL moved %u\n", frame_next, stall - stall_start);
  request_selftest(tb);
  const uint32_t between = tb.apb_read(MRS_REG_CTRL, 0);
  request_selftest(tb);
  const uint32_t again = tb.apb_read(MRS_REG_CTRL, 0);
  const uint32_t still = tb.apb_read(MRS_REG_FRAME_NEXT, 0);
  check(tb, frame_next == 5 && still == 5 && between == kCtrlSelftest && again == kCtrlSelftest,
        "two requests while frames 3 and 4 are in flight and a frame start waits: CTRL " + hex(between) +
            " and " + hex(again) + ", FRAME_NEXT " + std::to_string(still));
  wait_summaries(tb, done + 4);
  drain(tb);
  generated.insert(generated.end(), {false, false, true, false});
  check_outcomes(tb, 5, passing(config, true), signatures);

  // COMMIT and SELFTEST in one write: the generated frame takes the new set
  Config second = scene.configs.at(1);
  tb.write_config(second);
  done = tb.frames_done();
  tb.apb_write(MRS_REG_CTRL, kCtrlCommit | kCtrlSelftest, 0);
  wait_summaries(tb, done + 1);
  drain(tb);
  generated.push_back(true);
  check_outcomes(tb, 7, passing(second, true));
  check_tone_record(tb, 7, tone.cells.at(1), true);

  // A stream frame with the tone off leaves the STT registers
  done = tb.frames_done();
  tb.queue_beats(scene.frames.at(4).beats);
  wait_summaries(tb, done + 1);
  drain(tb);
  generated.push_back(false);
  const uint32_t status = tb.apb_read_checked(kSttStatus);
  check(tb, (status & 0xFFFF) == 7 && !frame_entries(tb, 8).tone(),
        "frame 8 with the tone off leaves STT_STATUS at frame 7 (" + hex(status) + ")");

  // Frames in the order of the requests
  std::string order;
  bool as_expected = true;
  for (uint32_t f = 0; f < generated.size(); f++) {
    const Frame entries = frame_entries(tb, f);
    as_expected = as_expected && entries.summary && entries.generated() == generated[f];
    order += std::string(f ? " " : "") + (entries.generated() ? "G" : "S");
  }
  check(tb, as_expected && mrs_model_frame_count(tb.model()) == generated.size(),
        "frames in request order: " + order + " (" + std::to_string(mrs_model_frame_count(tb.model())) +
            " admitted)");
  check_generated_flags(tb, 0, static_cast<uint32_t>(generated.size() - 1));
  quiet_checks(tb);
}

// Preload RC[0] of configuration 0 from the scene's range cube and hold it
// against the frame's own writes
bool preload_rc0(Testbench &tb, const Scene &scene, const std::string &dir) {
  uint32_t cfg[MRS_CFG_WORDS] = {};
  for (const auto &entry : scene.configs.at(0))
    if (entry.first < MRS_REG_CFG_BASE + 4 * MRS_CFG_WORDS && entry.first >= MRS_REG_CFG_BASE)
      cfg[(entry.first - MRS_REG_CFG_BASE) / 4] = entry.second;
  const uint64_t rc0 = cfg[MRS_CFG_RC_BASE0_LO] & 0xFFFFF000u;
  std::FILE *file = std::fopen((dir + "/range_cube.bin").c_str(), "rb");
  if (!file) {
    tb.fail("no range_cube.bin in the scene");
    return false;
  }
  std::vector<uint8_t> cube(MRS_CUBE_BYTES);
  const size_t got = std::fread(cube.data(), 1, cube.size(), file);
  std::fclose(file);
  tb.memory().write(rc0, cube.data(), got);
  mrs_model_mem_write(tb.model(), rc0, cube.data(), got);
  tb.add_region(rc0, rc0 + MRS_CUBE_BYTES, 4);
  std::printf("preloaded %zu bytes of RC[0]\n", got);
  return true;
}

// The cell check not made: an aborted frame in add mode, then the tone cell of a
// preloaded range cube dropped by the list overflow. Neither raises SELFTEST.
void test_notmade(Testbench &tb, const Scene &scene, const std::string &dir) {
  load_tone(tb, dir);
  // Preload RC[0] of the overflow configuration and hold it
  if (!preload_rc0(tb, scene, dir)) return;

  Setup setup;
  bring_up(tb, scene, setup, 13, true);
  tb.write_config(scene.configs.at(2));
  tb.commit(0);

  // Aborted frame in add mode, every signature compare enabled
  uint32_t done = tb.frames_done();
  tb.queue_beats(scene.frames.at(0).beats);
  wait_summaries(tb, done + 1);
  drain(tb);
  Expected expected = passing(scene.configs.at(2), false);
  for (int k = 0; k < 3; k++)
    if (expected.sig[k] == kPassed) expected.sig[k] = kAborted;
  expected.cell = kAborted;
  check(tb, frame_entries(tb, 0).aborted(), "frame 0 aborted by its short line");
  check_outcomes(tb, 0, expected);

  // A good frame in add mode passes
  tb.write_config(scene.configs.at(1));
  tb.commit(0);
  done = tb.frames_done();
  tb.queue_beats(scene.frames.at(1).beats);
  wait_summaries(tb, done + 1);
  drain(tb);
  check_outcomes(tb, 1, passing(scene.configs.at(1), false));

  // List overflow drops the tone cell
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  done = tb.frames_done();
  tb.queue_beats(scene.frames.at(2).beats);
  wait_summaries(tb, done + 1);
  drain(tb);
  const Frame entries = frame_entries(tb, 2);
  const uint32_t total = entries.words[1] >> 16, drops = entries.words[2] & 0xFFFF;
  std::printf("frame 2: detections %u, kept %u, dropped %u\n", total, entries.words[1] & 0x1FFF, drops);
  check(tb, drops > 0 && ((entries.flags() >> 5) & 1), "frame 2 list overflow with summary flag 5");
  expected = passing(scene.configs.at(0), false);
  expected.cell = kDropped;
  check_outcomes(tb, 2, expected);
  quiet_checks(tb);
}

// A wrong expected signature, a wrong cell and a wrong angle each fail their
// check and raise SELFTEST, between generated frames that pass
void test_fail(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  const ToneCell &cell = tone.cells.at(0);
  Setup setup;
  bring_up(tb, scene, setup, 10, true);

  // Enable SELFTEST alone, so that irq follows it
  tb.apb_write(MRS_REG_IRQ_ENABLE, kIrqSelftest, 0);
  const uint32_t seed = config_value(scene.configs.at(0), kToneSeed);

  struct Case {
    const char *name;
    std::function<void(Config &)> adjust;
    uint32_t sig[3];
    uint32_t cell;
  };
  const uint32_t range = cell.range + 6;
  const uint32_t az = static_cast<uint32_t>(std::lround(cell.az)) + 30;
  const std::vector<Case> cases = {
      {"all checks pass", nullptr, {kPassed, kPassed, kPassed}, kPassed},
      {"range-cube signature expected with bit 0 flipped",
       [](Config &c) { set_value(c, kSigExpect[0], config_value(c, kSigExpect[0]) ^ 1); },
       {kFailed, kPassed, kPassed}, kPassed},
      {"Doppler-cube signature expected with bit 31 flipped",
       [](Config &c) { set_value(c, kSigExpect[1], config_value(c, kSigExpect[1]) ^ 0x80000000u); },
       {kPassed, kFailed, kPassed}, kPassed},
      {"records signature expected as zero", [](Config &c) { set_value(c, kSigExpect[2], 0); },
       {kPassed, kPassed, kFailed}, kPassed},
      {"tone cell six range bins away",
       [range](Config &c) { set_value(c, kCheckCell, (config_value(c, kCheckCell) & ~0xFFu) | range); },
       {kPassed, kPassed, kPassed}, kFailed},
      {"expected azimuth 30 steps away",
       [az](Config &c) { set_value(c, kCheckAngle, (config_value(c, kCheckAngle) & ~0xFFu) | az); },
       {kPassed, kPassed, kPassed}, kFailed},
      {"beam SNR above the record's",
       [](Config &c) { set_value(c, kCheckAngle, config_value(c, kCheckAngle) | (0x1FFu << 16)); },
       {kPassed, kPassed, kPassed}, kFailed},
      {"all checks pass again", nullptr, {kPassed, kPassed, kPassed}, kPassed},
  };
  for (const Case &item : cases) {
    std::printf("case: %s\n", item.name);
    const Generated run = run_generated(tb, scene, tone, setup, 0, seed, item.adjust);
    Expected expected{{item.sig[0], item.sig[1], item.sig[2]}, item.cell, true};
    const bool failed = item.cell == kFailed || item.sig[0] == kFailed || item.sig[1] == kFailed ||
                        item.sig[2] == kFailed;
    tb.run(4);
    check(tb, tb.irq() == failed, std::string("irq ") + (tb.irq() ? "high" : "low") + " after the summary");
    check_outcomes(tb, run.frame, expected, run.signatures);
    tb.run(4);
    check(tb, !tb.irq(), "irq low once SELFTEST is cleared");
  }
  tb.apb_write(MRS_REG_IRQ_ENABLE, 0x3F, 0);
  quiet_checks(tb);
}

namespace {

// rst_n alone, then an ID read and a stray beat presented in the first cycle
// with the resets high, decided and taken when the specification says
void reset_with_access(Testbench &tb) {
  tb.clear_stream();
  tb.reset_block(2, false, true);
  const double gap = tb.settings().stream_gap;
  tb.settings().stream_gap = 0;
  tb.queue_beats(std::vector<Beat>(1, kStray));
  tb.first_beat_after_reset = 0;
  const uint64_t start = tb.now();
  const uint32_t ctrl = tb.apb_read(MRS_REG_CTRL, 0);
  tb.settings().stream_gap = gap;
  check(tb, ctrl == 0 && tb.now() == start + 3,
        "CTRL read set up in the first cycle with the resets high completes " +
            std::to_string(tb.now() - start) + " cycles later with " + hex(ctrl));
  tb.run_until([&] { return tb.stream_idle(); }, 1000, "stray beat taken");
  check(tb, tb.first_beat_after_reset == start + 2,
        "stream beat presented then is taken " + std::to_string(tb.first_beat_after_reset - start) +
            " cycles later");
}

// After a reset the self-test registers read zero, no generated frame follows
// the commit, and the next stream frame is frame 0
void after_reset(Testbench &tb, const Scene &scene, Setup &setup) {
  bool zero = true;
  for (uint32_t addr : {kSttStatus, kSttSig[0], kSttSig[1], kSttSig[2], kToneCtrl, kCheckCell})
    zero = zero && tb.apb_read_checked(addr) == 0;
  check(tb, zero, "self-test registers read zero after the reset");
  bring_up(tb, scene, setup, 12, false);
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  tb.run(20000);
  const uint32_t next = tb.apb_read_checked(MRS_REG_FRAME_NEXT);
  check(tb, next == 0, "no generated frame after the reset and the commit (FRAME_NEXT " +
                           std::to_string(next) + ")");
  const uint32_t done = tb.frames_done();
  tb.queue_beats(scene.frames.at(4).beats);
  wait_summaries(tb, done + 1);
  drain(tb);
  const Frame entries = frame_entries(tb, 0);
  check(tb, entries.summary && !entries.generated() && !entries.tone(),
        "frame 0 after the reset comes from the stream");
  quiet_checks(tb);
}

}  // namespace

// rst_n alone during a generated frame and with a request pending
void test_resets(Testbench &tb, const Scene &scene, const std::string &dir) {
  load_tone(tb, dir);
  Setup setup;

  // During the acquisition of a generated frame
  std::printf("reset case: rst_n during a generated frame\n");
  bring_up(tb, scene, setup, 12, true);
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  request_selftest(tb);
  tb.run_until([&] { return tb.apb_read(MRS_REG_CNT_LINES) >= 20; }, kFrameLimit,
               "generated lines");
  const uint32_t status = tb.apb_read(MRS_REG_STATUS, 0);
  check(tb, status & (1u << 2), "acquisition of the generated frame runs at the reset");
  reset_with_access(tb);
  after_reset(tb, scene, setup);

  // With the request pending behind two frames in flight
  std::printf("reset case: rst_n with the request pending\n");
  bring_up(tb, scene, setup, 12, false);
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  for (uint32_t k = 0; k < 3; k++) tb.queue_beats(scene.frames.at(k).beats);
  tb.run_until([&] { return tb.apb_read(MRS_REG_FRAME_NEXT) >= 2; }, kFrameLimit, "frames 0 and 1");
  request_selftest(tb);
  const uint32_t ctrl = tb.apb_read(MRS_REG_CTRL, 0);
  const uint32_t next = tb.apb_read(MRS_REG_FRAME_NEXT, 0);
  check(tb, ctrl == kCtrlSelftest && next == 2,
        "request pending with frames 0 and 1 in flight (CTRL " + hex(ctrl) + ")");
  reset_with_access(tb);
  after_reset(tb, scene, setup);
}

// Commit checks of the self-test registers, register fields and strobes
void test_commit(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  const std::vector<uint32_t> pending = {kToneCtrl,     kToneAlpha,    kToneBeta,     kToneSeed,
                                         kCheckCell,    kCheckAngle,   kSigCtrl,      kSigExpect[0],
                                         kSigExpect[1], kSigExpect[2]};
  const std::vector<uint32_t> masks = {0x00001F01, 0x00FFFFFF, 0x00FFFFFF, 0xFFFFFFFF, 0x801F7FFF,
                                       0x01FFFFFF, 0x00000007, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF};

  // Reset values
  bool zero = true;
  for (uint32_t addr : pending) zero = zero && tb.apb_read_checked(addr) == 0;
  for (uint32_t addr : {kSttStatus, kSttSig[0], kSttSig[1], kSttSig[2]})
    zero = zero && tb.apb_read_checked(addr) == 0;
  check(tb, zero, "self-test registers reset to zero");

  // Fields and byte strobes
  bool fields = true;
  for (size_t k = 0; k < pending.size(); k++) {
    tb.apb_write(pending[k], 0xFFFFFFFF, 0);
    fields = fields && tb.apb_read_checked(pending[k]) == masks[k];
    tb.apb_write(pending[k], 0, 0);
    tb.apb_write(pending[k], 0xFFFFFFFF, 0, 0x2);
    fields = fields && tb.apb_read_checked(pending[k]) == (masks[k] & 0x0000FF00);
    tb.apb_write(pending[k], 0, 0);
  }
  check(tb, fields, "self-test register fields and byte strobes");

  // Read-only and unmapped words
  for (uint32_t addr : {kSttStatus, kSttSig[0], kSttSig[1], kSttSig[2]}) tb.apb_write(addr, 1, 1);
  for (uint32_t addr : {0x180u, 0x1ACu, 0x1B0u, 0x1B4u, 0x1B8u, 0x1BCu}) {
    tb.apb_read(addr, 1);
    tb.apb_write(addr, 1, 1);
  }
  check(tb, tb.apb_read_checked(kSttStatus) == 0, "STT_STATUS unchanged by a write");

  Setup setup;
  bring_up(tb, scene, setup, 10, true);
  const Config base = scene.configs.at(0);
  const uint32_t n_range = config_value(base, MRS_REG_CFG_BASE + 4 * MRS_CFG_N_RANGE);
  const uint32_t cell = config_value(base, kCheckCell);
  const uint32_t enable = 1u << 31;
  auto k_field = [](int32_t k) { return (uint32_t(k) & 0x1F) << 16; };
  struct Case {
    std::string name;
    uint32_t check_cell, tone_ctrl;
    bool accepted;
  };
  const uint32_t noise = config_value(base, kToneCtrl) & ~0x1F00u;
  const std::vector<Case> cases = {
      {"CHECK_CELL.RANGE at N_r", enable | n_range, noise, false},
      {"CHECK_CELL.RANGE 255", enable | 255, noise, false},
      {"CHECK_CELL.K of -16 with the check off", k_field(-16) | 3, noise, false},
      {"CHECK_CELL.K of -16 with the check on", enable | k_field(-16) | 3, noise, false},
      {"TONE_CTRL.NOISE 17", cell, noise | (17u << 8), false},
      {"TONE_CTRL.NOISE 31", cell, noise | (31u << 8), false},
      {"RANGE N_r - 1, K of -15 and NOISE 16", enable | k_field(-15) | (n_range - 1), noise | (16u << 8), true},
      {"RANGE 200 with the check off, K of 15", k_field(15) | 200, noise, true},
      {"the scene's configuration", cell, config_value(base, kToneCtrl), true},
  };
  uint32_t frames = 0;
  for (const Case &item : cases) {
    Config config = base;
    set_value(config, kCheckCell, item.check_cell);
    set_value(config, kToneCtrl, item.tone_ctrl);
    tb.write_config(config);
    tb.commit(item.accepted ? 0 : 1);
    const bool armed = tb.apb_read(MRS_REG_STATUS, 0) & kStatusArmed;
    const bool model_armed = mrs_model_armed(tb.model());
    check(tb, armed == item.accepted && model_armed == item.accepted,
          item.name + (item.accepted ? ": commit accepted, set armed" : ": commit refused, nothing armed"));
    if (!item.accepted) continue;

    // Writes are refused while armed, and a generated frame takes the set
    tb.apb_write(kToneSeed, 0x1234, 1);
    const uint32_t done = tb.frames_done();
    request_selftest(tb);
    wait_summaries(tb, done + 1);
    drain(tb);
    const Frame entries = frame_entries(tb, frames);
    check(tb, entries.summary && entries.generated() && entries.tone() &&
                  !(tb.apb_read(MRS_REG_STATUS, 0) & kStatusArmed),
          "frame " + std::to_string(frames) + " generated on the committed set");
    tb.apb_write(MRS_REG_IRQ_STATUS, kIrqSelftest, 0);
    frames++;
  }
  check_tone_record(tb, frames - 1, tone.cells.at(0), true);
  check(tb, frame_entries(tb, frames - 1).cell() == kPassed, "the scene's cell check passes");
  check_generated_flags(tb, 0, frames - 1);
  quiet_checks(tb);
}

// Full-size generated frame: cycles from its last sample to its last record and
// to the frame-done interrupt. A stray beat waits at the input while the frame
// is generated and is taken once its last line has been judged.
void test_latency(Testbench &tb, const Scene &scene, const std::string &dir) {
  const ToneScene tone = load_tone(tb, dir);
  Setup setup;
  bring_up(tb, scene, setup, 13, true);
  tb.apb_write(MRS_REG_IRQ_ENABLE, kIrqFrameDone, 0);
  Config config = scene.configs.at(0);
  uint32_t signatures[3] = {};
  std::printf("model run ahead on the full-size frame\n");
  if (!signatures_ahead(scene, setup, config, signatures)) tb.fail("no signatures from the model run ahead");
  for (int k = 0; k < 3; k++) set_value(config, kSigExpect[k], signatures[k]);
  tb.write_config(config);
  tb.commit(0);
  request_selftest(tb);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_CTRL) & kCtrlSelftest); }, 100000, "admission");
  const uint64_t admitted = tb.now();
  tb.settings().stream_gap = 0;
  tb.queue_beats(std::vector<Beat>(1, kStray));
  tb.run_until([&] { return tb.stream_idle(); }, 100000000, "end of the generated lines");
  const uint64_t last_sample = tb.last_beat_time;
  wait_summaries(tb, 1, 20000000);
  const uint64_t summary = tb.last_summary_time;
  tb.run_until([&] { return tb.irq(); }, 100000, "interrupt");
  const uint64_t interrupt = tb.now();
  drain(tb);
  check_outcomes(tb, 0, passing(config, true), signatures);
  check_tone_record(tb, 0, tone.cells.at(0), true);
  std::printf("latency: generated frame admitted at cycle %" PRIu64 ", input free at %" PRIu64
              " (%" PRIu64 " cycles of generated lines), last record and summary at %" PRIu64
              ", interrupt at %" PRIu64 "\n",
              admitted, last_sample, last_sample - admitted, summary, interrupt);
  std::printf("latency: %" PRIu64 " cycles to the last record, %" PRIu64
              " to the interrupt (target 5,000,000), %u records\n",
              summary - last_sample, interrupt - last_sample, tb.records_checked());
  check(tb, summary - last_sample <= 5000000 && interrupt - last_sample <= 5000000,
        "last record and interrupt within 5,000,000 cycles of the last generated sample");
  check_generated_flags(tb, 0, 0);
  quiet_checks(tb);
}

// The full-size latency frame from a preloaded range cube with add mode on
void test_latency_add(Testbench &tb, const Scene &scene, const std::string &dir) {
  load_tone(tb, dir);
  if (!preload_rc0(tb, scene, dir)) return;

  Setup setup;
  bring_up(tb, scene, setup, 13, true);
  tb.apb_write(MRS_REG_IRQ_ENABLE, kIrqFrameDone, 0);
  tb.write_config(scene.configs.at(0));
  tb.commit(0);
  tb.queue_beats(scene.frames.at(0).beats);
  tb.run_until([&] { return tb.stream_idle(); }, 100000000, "stream sent");
  const uint64_t last_sample = tb.last_beat_time;
  wait_summaries(tb, 1, 20000000);
  const uint64_t summary = tb.last_summary_time;
  tb.run_until([&] { return tb.irq(); }, 100000, "interrupt");
  const uint64_t interrupt = tb.now();
  drain(tb);
  check_outcomes(tb, 0, passing(scene.configs.at(0), false));
  std::printf("latency: last input sample at cycle %" PRIu64 ", last record and summary at %" PRIu64
              ", interrupt at %" PRIu64 "\n", last_sample, summary, interrupt);
  std::printf("latency: %" PRIu64 " cycles to the interrupt (target 5,000,000), %u records, "
              "%u two-target requests\n",
              interrupt - last_sample, tb.records_checked(), mrs_model_frame_requests(tb.model(), 0));
  check(tb, interrupt - last_sample <= 5000000, "frame latency within 5,000,000 cycles with add mode on");
  quiet_checks(tb);
}

}  // namespace mrs_tone
