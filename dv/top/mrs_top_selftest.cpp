// Self-test fault detection

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "mrs_tb.h"

namespace mrs_selftest {

using mrs_tb::Scene;
using mrs_tb::Testbench;

namespace {

using Config = std::vector<std::pair<uint32_t, uint32_t>>;

const uint64_t kRingBase = 0x20000000;
const uint32_t kRingLog = 12;
const uint32_t kCtrlCommit = 1u << MRS_CTRL_COMMIT;
const uint32_t kCtrlHold = 1u << MRS_CTRL_ANGLE_HOLD;
const uint32_t kCtrlSelftest = 1u << MRS_CTRL_SELFTEST;
const uint32_t kStatusAngleBusy = 1u << 5;
const uint32_t kIrqSelftest = 1u << MRS_IRQ_SELFTEST;
const uint32_t kSigRegister[3] = {MRS_REG_SIG_RC_EXPECT, MRS_REG_SIG_DC_EXPECT,
                                  MRS_REG_SIG_REC_EXPECT};
const uint32_t kSttSigRegister[3] = {MRS_REG_STT_SIG_RC, MRS_REG_STT_SIG_DC, MRS_REG_STT_SIG_REC};
const char *const kSigNames[3] = {"range-cube", "Doppler-cube", "records"};
const uint64_t kFillBytes = 4ull << 20;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string plusarg(int argc, char **argv, const std::string &name, const std::string &fallback) {
  const std::string prefix = "+" + name + "=";
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return argv[k] + prefix.size();
  return fallback;
}

const char *outcome_name(uint32_t code) {
  static const char *const names[] = {"off", "passed", "FAILED", "not made (aborted)",
                                      "not made (dropped)"};
  return code < 5 ? names[code] : "unknown";
}

uint32_t config_value(const Config &config, uint32_t addr) {
  for (const auto &entry : config)
    if (entry.first == addr) return entry.second;
  return 0;
}

void set_value(Config &config, uint32_t addr, uint32_t value) {
  for (auto &entry : config)
    if (entry.first == addr) {
      entry.second = value;
      return;
    }
  config.emplace_back(addr, value);
}

uint32_t config_word(const Config &config, uint32_t word) {
  return config_value(config, MRS_REG_CFG_BASE + 4 * word);
}

// Plan of tone.txt: generated frames and the scene table set of each configuration

struct Step {
  uint32_t config, seed;
};

struct Plan {
  std::map<uint32_t, uint32_t> tables;
  std::map<uint32_t, bool> pair, el_pair;
  std::vector<Step> steps;

  bool load(const std::string &dir) {
    std::ifstream file(dir + "/tone.txt");
    std::string line;
    while (std::getline(file, line)) {
      std::istringstream fields(line);
      std::string kind, key;
      fields >> kind;
      if (kind == "config") {
        uint32_t index, set, range, doppler, is_pair, is_el_pair;
        int32_t k;
        double az;
        fields >> index >> key >> set >> key >> range >> key >> doppler >> key >> k >> key >> az >>
            key >> is_pair >> key >> is_el_pair;
        tables[index] = set;
        pair[index] = is_pair != 0;
        el_pair[index] = is_el_pair != 0;
      } else if (kind == "plan") {
        fields >> key;
        if (key != "generated") continue;
        Step step{};
        fields >> step.config >> std::hex >> step.seed;
        steps.push_back(step);
      }
    }
    return !steps.empty();
  }
};

std::string describe(const Config &config, bool pair, bool el_pair) {
  std::string text = config_word(config, MRS_CFG_MIMO_MODE) & 1 ? "DDM" : "TDM";
  text += config_word(config, MRS_CFG_CUBE_FORMAT) & 1 ? " BFP" : " 16-bit";
  if (config_word(config, MRS_CFG_DMLE_CTRL) & 1) text += ", elevation DML";
  if (config_value(config, MRS_REG_VEL_CTRL) & 1) {
    int32_t k = (config_value(config, MRS_REG_CHECK_CELL) >> MRS_CHECK_CELL_K) & 0x1F;
    if (k & 0x10) k -= 32;
    text += ", velocity k " + std::to_string(k);
  }
  text += pair ? ", pair" : ", single";
  return text + (el_pair ? " with an elevation pair" : "");
}

// Block and model bring-up

struct Setup {
  std::array<int, 2> loaded{{-1, -1}};
};

void model_table(mrs_model *model, uint32_t id, uint32_t set, const std::vector<uint32_t> &words) {
  mrs_model_apb_write(model, MRS_REG_TBL_SEL, id | (set << 8), 0xF);
  mrs_model_apb_write(model, MRS_REG_TBL_INDEX, 0, 0xF);
  for (uint32_t word : words) mrs_model_apb_write(model, MRS_REG_TBL_DATA, word, 0xF);
}

void load_set(Testbench &tb, const Scene &scene, Setup &setup, uint32_t scene_set, uint32_t set) {
  std::printf("table set %u takes scene set %u\n", set, scene_set);
  for (const auto &table : scene.sets.at(scene_set)) tb.write_table(table.first, set, table.second, 0);
  setup.loaded[set] = static_cast<int>(scene_set);
}

void bring_up(Testbench &tb, const Scene &scene, Setup &setup) {
  std::printf("bring-up: ring of %u entries, %zu table sets in the scene\n", 1u << kRingLog,
              scene.sets.size());
  tb.setup_ring(kRingBase, kRingLog);
  tb.apb_write(MRS_REG_IRQ_ENABLE, 0x3F, 0);
  tb.apb_write(MRS_REG_COAL_COUNT, 8, 0);
  tb.apb_write(MRS_REG_COAL_TIMEOUT, 4000, 0);
  for (uint32_t set = 0; set < scene.sets.size() && set < 2; set++) load_set(tb, scene, setup, set, set);

  // Large tables with the angle stage held
  tb.apb_write(MRS_REG_CTRL, kCtrlHold, 0);
  tb.run_until([&] { return !(tb.apb_read(MRS_REG_STATUS) & kStatusAngleBusy); }, 2000000,
               "angle stage idle");
  for (const auto &table : scene.large) tb.write_table(table.first, 0, table.second, 0);
  tb.apb_write(MRS_REG_CTRL, 0, 0);
}

// Start every cube buffer of the scene from random bytes, so that a read of a
// unit the frame did not write changes the frame
void fill_cubes(Testbench &tb, const Scene &scene, uint64_t seed) {
  std::vector<uint64_t> bases;
  for (const Config &config : scene.configs)
    for (uint32_t lo : {MRS_CFG_RC_BASE0_LO, MRS_CFG_RC_BASE1_LO, MRS_CFG_DC_BASE0_LO,
                        MRS_CFG_DC_BASE1_LO}) {
      const uint64_t base = (uint64_t(config_word(config, lo + 1) & 0xFF) << 32) |
                            (config_word(config, lo) & 0xFFFFF000u);
      if (std::find(bases.begin(), bases.end(), base) == bases.end()) bases.push_back(base);
    }
  for (size_t k = 0; k < bases.size(); k++) tb.fill_random(bases[k], kFillBytes, seed + k);
  std::printf("random fill: %zu cube buffers, %" PRIu64 " bytes each\n", bases.size(), kFillBytes);
}

// Signatures of the generated frame of a configuration from a model instance
// of its own, with the tables that the block holds. The records signature
// leaves out the frame and seq fields, so frame 0 there stands for any frame.
bool signatures_ahead(const Scene &scene, const Setup &setup, const Config &config, uint32_t *sig) {
  mrs_model *model = mrs_model_new();
  mrs_model_apb_write(model, MRS_REG_RING_BASE_LO, static_cast<uint32_t>(kRingBase), 0xF);
  mrs_model_apb_write(model, MRS_REG_RING_BASE_HI, static_cast<uint32_t>(kRingBase >> 32), 0xF);
  mrs_model_apb_write(model, MRS_REG_RING_SIZE, kRingLog, 0xF);
  for (uint32_t set = 0; set < 2; set++)
    if (setup.loaded[set] >= 0)
      for (const auto &table : scene.sets.at(setup.loaded[set]))
        model_table(model, table.first, set, table.second);
  mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlHold, 0xF);
  for (const auto &table : scene.large) model_table(model, table.first, 0, table.second);
  mrs_model_apb_write(model, MRS_REG_CTRL, 0, 0xF);
  for (const auto &entry : config) mrs_model_apb_write(model, entry.first, entry.second, 0xF);
  const int refused = mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlCommit, 0xF);
  mrs_model_apb_write(model, MRS_REG_CTRL, kCtrlSelftest, 0xF);
  const bool found = !refused && mrs_model_frame_signatures(model, 0, sig);
  mrs_model_free(model);
  return found;
}

// Results of one generated frame, read from the block

struct Result {
  uint32_t status = 0;
  uint32_t signatures[3] = {};
  uint32_t irq = 0;
  bool summary = false;
  std::array<uint32_t, 8> words{};

  uint32_t stt_sig(int k) const { return (status >> (MRS_STT_SIG + 2 * k)) & 3; }
  uint32_t stt_cell() const { return (status >> MRS_STT_CELL) & 7; }
  uint32_t flags() const { return words[3] >> 16; }
  uint32_t summary_sig(int k) const { return (words[6] >> (16 + 2 * k)) & 3; }
  uint32_t summary_cell() const { return (words[6] >> 24) & 7; }
};

// Summary of the frame among the ring entries written since first, taken from
// memory as the block wrote it
bool find_summary(Testbench &tb, uint32_t first, uint32_t head, uint32_t frame,
                  std::array<uint32_t, 8> &words) {
  const uint32_t mask = (1u << kRingLog) - 1;
  for (uint32_t k = head; k != first; k--) {
    const uint64_t addr = kRingBase + uint64_t((k - 1) & mask) * 32;
    tb.memory().read(addr, reinterpret_cast<uint8_t *>(words.data()), 32);
    if ((words[0] >> 30) == 2 && (words[0] & 0xFFFF) == frame) return true;
  }
  return false;
}

// Wait for the block's own count of frames done. Polls are spaced so that the
// APB reads do not slow the frame down
bool wait_done(Testbench &tb, uint32_t before, uint64_t limit) {
  const uint64_t end = tb.now() + limit;
  uint64_t next_poll = 0;
  while (tb.now() < end) {
    tb.run(1);
    if (tb.now() < next_poll) continue;
    next_poll = tb.now() + 256;
    if (tb.apb_read(MRS_REG_CNT_FRAMES_DONE, 0) != before) return true;
  }
  return false;
}

}  // namespace

// Generated frames of the scene with the expected signatures of the reference
// model. Every check must pass on the product, and the closing line tells
// whether the block itself reported a failed check
void test_selftest(Testbench &tb, const Scene &scene, const std::string &dir, int argc, char **argv) {
  const uint64_t frame_limit = std::stoull(plusarg(argc, argv, "frame_limit", "3000000"));
  tb.settings().selftest_check = false;
  tb.settings().watchdog = std::max<uint64_t>(tb.settings().watchdog, 1000000);

  Plan plan;
  if (!plan.load(dir)) {
    tb.fail("no generated frames in " + dir + "/tone.txt");
    std::printf("selftest: unseen\n");
    return;
  }
  Setup setup;
  fill_cubes(tb, scene, 0x5E1F7E57);
  bring_up(tb, scene, setup);

  uint32_t passed = 0, reported = 0;
  for (const Step &step : plan.steps) {
    Config config = scene.configs.at(step.config);
    const uint32_t set = config_word(config, MRS_CFG_TABLE_SET) & 1;
    const uint32_t scene_set = plan.tables.count(step.config) ? plan.tables.at(step.config) : set;
    if (setup.loaded[set] != int(scene_set)) load_set(tb, scene, setup, scene_set, set);

    // Program the expected signatures and the cell check
    uint32_t expected[3] = {};
    set_value(config, MRS_REG_TONE_SEED, step.seed);
    set_value(config, MRS_REG_SIG_CTRL, 7);
    set_value(config, MRS_REG_CHECK_CELL, config_value(config, MRS_REG_CHECK_CELL) | (1u << MRS_CHECK_CELL_ENABLE));
    if (!signatures_ahead(scene, setup, config, expected)) {
      tb.fail("configuration " + std::to_string(step.config) + ": no signatures from the model run ahead");
      continue;
    }
    for (int k = 0; k < 3; k++) set_value(config, kSigRegister[k], expected[k]);
    tb.write_config(config);
    tb.commit(0);

    // Request the generated frame and wait for its summary
    const uint32_t frame = tb.apb_read(MRS_REG_FRAME_NEXT, 0) & 0xFFFF;
    const uint32_t first = tb.apb_read(MRS_REG_RING_HEAD, 0);
    const uint32_t before = tb.apb_read(MRS_REG_CNT_FRAMES_DONE, 0);
    const uint64_t start = tb.now();
    std::printf("generated frame %u: configuration %u (%s), seed %s, expected %s %s %s\n", frame,
                step.config, describe(config, plan.pair[step.config], plan.el_pair[step.config]).c_str(), hex(step.seed).c_str(),
                hex(expected[0]).c_str(), hex(expected[1]).c_str(), hex(expected[2]).c_str());
    tb.request_selftest(0);
    if (!wait_done(tb, before, frame_limit)) {
      tb.fail("watchdog: generated frame " + std::to_string(frame) + " not done after " +
              std::to_string(frame_limit) + " cycles");
      std::printf("selftest: detected\n");
      return;
    }

    // Outcomes from STT_STATUS, the STT signatures, the interrupt and the summary
    tb.run(64);
    Result result;
    result.status = tb.apb_read(MRS_REG_STT_STATUS, 0);
    for (int k = 0; k < 3; k++) result.signatures[k] = tb.apb_read(kSttSigRegister[k], 0);
    result.irq = tb.apb_read(MRS_REG_IRQ_STATUS, 0);
    if (result.irq & kIrqSelftest) tb.apb_write(MRS_REG_IRQ_STATUS, kIrqSelftest, 0);
    const uint32_t head = tb.apb_read(MRS_REG_RING_HEAD, 0);
    result.summary = find_summary(tb, first, head, frame, result.words);

    const bool stt_frame = (result.status & 0xFFFF) == frame && ((result.status >> MRS_STT_GENERATED) & 1);
    bool failed = stt_frame && ((result.status >> MRS_STT_FAILED) & 1);
    bool all_passed = stt_frame && !failed && result.stt_cell() == MRS_CELL_PASSED && !(result.irq & kIrqSelftest);
    std::string line = "frame " + std::to_string(frame) + " after " + std::to_string(tb.now() - start) +
                       " cycles: STT_STATUS " + hex(result.status);
    for (int k = 0; k < 3; k++) {
      const uint32_t code = result.stt_sig(k);
      failed = failed || (stt_frame && code == MRS_SIG_FAILED);
      all_passed = all_passed && code == MRS_SIG_PASSED && result.signatures[k] == expected[k];
      line += std::string(", ") + kSigNames[k] + " " + outcome_name(code) + " (" + hex(result.signatures[k]) + ")";
    }
    line += std::string(", cell ") + outcome_name(result.stt_cell());
    failed = failed || (stt_frame && result.stt_cell() == MRS_CELL_FAILED);
    if (!stt_frame) line += ", STT_STATUS holds no result of this frame";

    if (result.summary) {
      bool same = true;
      for (int k = 0; k < 3; k++) {
        failed = failed || result.summary_sig(k) == MRS_SIG_FAILED;
        same = same && result.summary_sig(k) == result.stt_sig(k);
      }
      failed = failed || result.summary_cell() == MRS_CELL_FAILED || ((result.flags() >> 15) & 1);
      same = same && result.summary_cell() == result.stt_cell();
      all_passed = all_passed && same && ((result.flags() >> 13) & 3) == 3 && !((result.flags() >> 15) & 1);
      line += same ? ", summary the same" : ", summary differs (flags " + hex(result.flags()) + ")";
    } else {
      all_passed = false;
      line += ", no summary in the ring";
    }
    line += ", IRQ_STATUS.SELFTEST " + std::to_string((result.irq >> MRS_IRQ_SELFTEST) & 1);
    std::printf("%s\n", line.c_str());

    passed += all_passed;
    reported += failed;
    if (!all_passed)
      tb.fail("generated frame " + std::to_string(frame) + (failed ? ": the block reports a failed check"
                                                                   : ": a check did not pass"));
  }

  std::printf("selftest: %u of %zu generated frames passed every check, %u reported a failed check\n",
              passed, plan.steps.size(), reported);
  std::printf("selftest: %s\n", reported ? "detected" : "unseen");
}

}  // namespace mrs_selftest
