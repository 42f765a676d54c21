// Motueka-RSP top-level testbench

#include "mrs_tb.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

#include "Vmrs_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace mrs_tb {

namespace {

const uint32_t kRingId = 4;
const uint32_t kBurstBeats[5] = {4, 128, 4, 24, 1};

uint32_t entry_field(const uint32_t *words, int hi, int lo) {
  uint32_t value = 0;
  for (int bit = lo; bit <= hi; bit++) value |= ((words[bit / 32] >> (bit % 32)) & 1) << (bit - lo);
  return value;
}

int32_t signed_field(const uint32_t *words, int hi, int lo) {
  const int width = hi - lo + 1;
  const uint32_t value = entry_field(words, hi, lo);
  return static_cast<int32_t>(value << (32 - width)) >> (32 - width);
}

std::string describe_entry(const uint32_t *words) {
  char text[768];
  const uint32_t kind = entry_field(words, 31, 30);
  if (kind == 1) {
    std::snprintf(text, sizeof text,
                  "record frame %u seq %u range %u doppler %u count %u flags 0x%02x az %u frac %d "
                  "az2 %u el %u el_frac %d beam_snr %u cfar_snr %u noise 0x%04x "
                  "doppler_full %d rotation %u ddm_exp %d el_count %u el_edge %u el_index %u "
                  "el_dml_frac %d el_index2 %u vel_resolved %u vel_weak %u generated %u",
                  entry_field(words, 15, 0), entry_field(words, 28, 16), entry_field(words, 39, 32),
                  entry_field(words, 46, 40), entry_field(words, 49, 48), entry_field(words, 63, 56),
                  entry_field(words, 71, 64), int8_t(entry_field(words, 79, 72)),
                  entry_field(words, 87, 80), entry_field(words, 98, 96),
                  int8_t(entry_field(words, 111, 104)), entry_field(words, 120, 112),
                  entry_field(words, 136, 128), entry_field(words, 159, 144),
                  signed_field(words, 171, 160), entry_field(words, 179, 176),
                  signed_field(words, 188, 184), entry_field(words, 193, 192),
                  entry_field(words, 194, 194), entry_field(words, 205, 200),
                  signed_field(words, 215, 208), entry_field(words, 221, 216),
                  entry_field(words, 222, 222), entry_field(words, 223, 223),
                  entry_field(words, 224, 224));
  } else if (kind == 2) {
    std::snprintf(text, sizeof text,
                  "summary frame %u seq %u records %u total %u drops %u failed %u requests %u "
                  "flags 0x%04x range_sat %u doppler_sat %u read_errors %u el_pairs %u "
                  "vel_resolved %u sig_rc %u sig_dc %u sig_rec %u cell_check %u",
                  entry_field(words, 15, 0), entry_field(words, 28, 16), entry_field(words, 44, 32),
                  entry_field(words, 63, 48), entry_field(words, 79, 64), entry_field(words, 95, 80),
                  entry_field(words, 108, 96), entry_field(words, 127, 112),
                  entry_field(words, 143, 128), entry_field(words, 159, 144),
                  entry_field(words, 175, 160), entry_field(words, 188, 176),
                  entry_field(words, 204, 192), entry_field(words, 209, 208),
                  entry_field(words, 211, 210), entry_field(words, 213, 212),
                  entry_field(words, 218, 216));
  } else {
    std::snprintf(text, sizeof text, "entry of kind %u: %08x %08x %08x %08x %08x %08x", kind,
                  words[0], words[1], words[2], words[3], words[4], words[5]);
  }
  return text;
}

}  // namespace

// Velocity disambiguation fields

VelocityFields record_velocity(const uint32_t *words) {
  VelocityFields fields;
  fields.doppler_full = signed_field(words, 171, 160);
  const int32_t bin = static_cast<int32_t>(entry_field(words, 46, 40));
  fields.folded = bin < 64 ? bin : bin - 128;
  fields.k = (fields.doppler_full - fields.folded) / 128;
  fields.resolved = entry_field(words, 222, 222) != 0;
  fields.weak = entry_field(words, 223, 223) != 0;
  return fields;
}

VelocitySummary summary_velocity(const uint32_t *words) {
  return {entry_field(words, 123, 123) != 0, entry_field(words, 124, 124) != 0,
          entry_field(words, 204, 192)};
}

// Scene files

bool Scene::load(const std::string &dir) {
  std::ifstream config(dir + "/config.txt");
  if (!config) return false;
  std::string word;
  while (config >> word) {
    if (word == "config") {
      uint32_t index;
      config >> index;
      configs.emplace_back();
    } else {
      uint32_t value;
      config >> std::hex >> value >> std::dec;
      configs.back().emplace_back(std::stoul(word, nullptr, 16), value);
    }
  }

  std::ifstream tables(dir + "/tables.txt");
  std::map<uint32_t, std::vector<uint32_t>> *target = nullptr;
  while (tables >> word) {
    if (word == "set") {
      uint32_t index;
      tables >> index;
      sets.emplace_back();
      target = &sets.back();
    } else if (word == "large") {
      target = &large;
    } else if (word == "table") {
      uint32_t id, count;
      tables >> id >> count;
      std::vector<uint32_t> words(count);
      for (uint32_t k = 0; k < count; k++) tables >> std::hex >> words[k] >> std::dec;
      (*target)[id] = words;
    }
  }

  // Elevation pair tables of further element counts, in cases that change it
  std::ifstream lengths(dir + "/dmle_tables.txt");
  while (lengths >> word) {
    uint32_t length, id, count;
    lengths >> length >> word >> id >> count;
    std::vector<uint32_t> words(count);
    for (uint32_t k = 0; k < count; k++) lengths >> std::hex >> words[k] >> std::dec;
    el_pair_tables[length] = words;
  }

  // Targets of an interleaved sequence, frame by frame
  std::ifstream truth(dir + "/velocity.txt");
  uint32_t truth_frame = 0;
  while (truth >> word) {
    if (word == "frame") {
      uint32_t number;
      truth >> truth_frame >> number;
      velocity_number[truth_frame] = number;
    } else {
      VelocityTarget target{truth_frame, 0, 0, 0, 0};
      truth >> target.range >> target.doppler >> target.az >> target.amp;
      velocity.push_back(target);
    }
  }

  std::ifstream scene(dir + "/scene.txt");
  while (scene >> word) {
    uint32_t index, config_index, count;
    std::string name;
    scene >> index >> config_index >> name >> count;
    Frame frame;
    frame.config = config_index;
    std::ifstream data(dir + "/" + name, std::ios::binary);
    for (uint32_t k = 0; k < count; k++) {
      uint8_t raw[16];
      data.read(reinterpret_cast<char *>(raw), 16);
      Beat beat;
      std::memcpy(&beat.data, raw, 8);
      std::memcpy(&beat.user, raw + 8, 2);
      beat.last = raw[10];
      frame.beats.push_back(beat);
    }
    frames.push_back(std::move(frame));
  }
  return !configs.empty() && !frames.empty();
}

// Memory

void Memory::write(uint64_t addr, const uint8_t *data, uint64_t bytes, const uint8_t *strobe) {
  uint64_t k = 0;
  while (k < bytes) {
    const uint64_t offset = (addr + k) & 0xFFF;
    const uint64_t chunk = std::min<uint64_t>(bytes - k, 4096 - offset);
    auto &page = pages_[(addr + k) >> 12];
    if (!page) {
      page = std::make_unique<std::array<uint8_t, 4096>>();
      page->fill(0);
    }
    if (strobe) {
      for (uint64_t n = 0; n < chunk; n++)
        if (strobe[k + n]) (*page)[offset + n] = data[k + n];
    } else {
      std::memcpy(page->data() + offset, data + k, chunk);
    }
    k += chunk;
  }
}

void Memory::read(uint64_t addr, uint8_t *data, uint64_t bytes) const {
  uint64_t k = 0;
  while (k < bytes) {
    const uint64_t offset = (addr + k) & 0xFFF;
    const uint64_t chunk = std::min<uint64_t>(bytes - k, 4096 - offset);
    auto found = pages_.find((addr + k) >> 12);
    if (found == pages_.end())
      std::memset(data + k, 0, chunk);
    else
      std::memcpy(data + k, found->second->data() + offset, chunk);
    k += chunk;
  }
}

// Testbench

Testbench::Testbench(int argc, char **argv, uint64_t seed, const Settings &settings,
                     const std::string &coverage_name)
    : context_(new VerilatedContext), settings_(settings), rng_(seed),
      coverage_name_(coverage_name) {
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  context_->commandArgs(argc, argv);
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], "+stt_check=", 11) == 0)
      settings_.selftest_check = argv[k][11] != '0';
  top_.reset(new Vmrs_top(context_.get()));
  model_ = mrs_model_new();
  top_->clk = 0;
  top_->rst_n = 0;
  top_->axi_rst_n = 0;
  top_->eval();
  for (int k = 0; k < 8; k++) cycle();
  rst_n_ = axi_rst_n_ = true;
  drain_ = false;
}

Testbench::~Testbench() {
  top_->final();
#if VM_COVERAGE
  if (!coverage_name_.empty()) VerilatedCov::write(coverage_name_.c_str());
#endif
  mrs_model_free(model_);
}

void Testbench::fail(const std::string &message) {
  errors_++;
  if (errors_ <= 40)
    std::printf("ERROR at cycle %" PRIu64 ": %s\n", time_, message.c_str());
  else if (errors_ == 41)
    std::printf("further errors are counted but not printed\n");
}

// Fields of a ring entry that differ from the model's, for the closing table
void Testbench::note_fields(const uint32_t *words, const uint32_t *expected) {
  struct Field {
    const char *name;
    int hi, lo;
  };
  static const Field record[] = {
      {"frame/seq", 28, 0},  {"range", 39, 32},     {"doppler", 46, 40},   {"count", 49, 48},
      {"flags.edge", 56, 56}, {"flags.read_error", 57, 57}, {"flags.requested", 58, 58},
      {"flags.capped", 59, 59}, {"flags.sat", 60, 60}, {"flags.tile", 61, 61},
      {"flags.format", 62, 62}, {"flags.weak", 63, 63},
      {"az_index", 71, 64},  {"az_frac", 79, 72},   {"az_index2", 87, 80}, {"el_beam", 98, 96},
      {"el_frac", 111, 104}, {"beam_snr", 120, 112}, {"cfar_snr", 136, 128}, {"noise", 159, 144},
      {"doppler_full", 171, 160}, {"rotation", 179, 176}, {"ddm_exp", 188, 184},
      {"el_count", 193, 192}, {"el_edge", 194, 194}, {"el_index", 205, 200},
      {"el_dml_frac", 215, 208}, {"el_index2", 221, 216}, {"vel_resolved", 222, 222},
      {"vel_weak", 223, 223}, {"generated", 224, 224}};
  static const Field summary[] = {
      {"frame/seq", 28, 0},  {"records", 44, 32},  {"total", 63, 48},      {"drops", 79, 64},
      {"failed_writes", 95, 80}, {"requests", 108, 96}, {"flags", 124, 112},
      {"range_sat", 143, 128}, {"doppler_sat", 159, 144}, {"read_errors", 175, 160},
      {"el_pairs", 188, 176}, {"vel_resolved", 204, 192}, {"flags.tone", 125, 125},
      {"flags.generated", 126, 126}, {"flags.selftest_failed", 127, 127},
      {"sig_rc", 209, 208}, {"sig_dc", 211, 210}, {"sig_rec", 213, 212},
      {"cell_check", 218, 216}};
  const bool is_record = (expected[0] >> 30) == 1;
  const Field *fields = is_record ? record : summary;
  const size_t count = is_record ? sizeof record / sizeof record[0] : sizeof summary / sizeof summary[0];
  for (size_t k = 0; k < count; k++)
    if (entry_field(words, fields[k].hi, fields[k].lo) !=
        entry_field(expected, fields[k].hi, fields[k].lo))
      field_mismatches_[std::string(is_record ? "record " : "summary ") + fields[k].name]++;
}

void Testbench::report_fields() const {
  if (field_mismatches_.empty()) return;
  std::printf("entry fields that differ from the model:\n");
  for (const auto &item : field_mismatches_)
    std::printf("  %-24s %u entries\n", item.first.c_str(), item.second);
}

bool Testbench::irq() const { return top_->irq; }

uint32_t Testbench::latency() {
  std::uniform_int_distribution<uint32_t> pick(settings_.latency_min, settings_.latency_max);
  return pick(rng_);
}

void Testbench::add_region(uint64_t lo, uint64_t hi, uint32_t kind, uint32_t resp) {
  regions_.push_back({lo, hi, kind, resp});
  if (kind & 3)
    mrs_model_error_range(model_, lo, hi, kind & 3);
  else
    mrs_model_protect_range(model_, lo, hi);
}

// Reads of [lo, hi) come back with a BFP exponent of 15 in every beat, in the
// model as here
void Testbench::add_corrupt_range(uint64_t lo, uint64_t hi) {
  regions_.push_back({lo, hi, 8, 0});
  mrs_model_corrupt_range(model_, lo, hi);
}

void Testbench::corrupt_beats(uint64_t addr, uint8_t *data, uint32_t beats) const {
  for (const Region &region : regions_) {
    if (region.kind != 8) continue;
    for (uint32_t k = 0; k < beats; k++) {
      const uint64_t beat = addr + uint64_t(k) * 32;
      if (beat >= region.lo && beat < region.hi) data[k * 32] |= 0x0F;
    }
  }
}

// Random bytes in this memory and in the model's image alike
void Testbench::fill_random(uint64_t addr, uint64_t bytes, uint64_t seed) {
  std::mt19937_64 random(seed);
  std::vector<uint8_t> data(bytes);
  for (uint64_t k = 0; k + 8 <= bytes; k += 8) {
    const uint64_t word = random();
    std::memcpy(&data[k], &word, 8);
  }
  memory_.write(addr, data.data(), bytes);
  mrs_model_mem_write(model_, addr, data.data(), bytes);
}

void Testbench::clear_error_regions() {
  regions_.erase(std::remove_if(regions_.begin(), regions_.end(),
                                [](const Region &region) { return region.kind != 4; }),
                 regions_.end());
  mrs_model_clear_error_ranges(model_);
}

uint32_t Testbench::region_resp(uint64_t addr, uint64_t bytes, uint32_t kind) const {
  for (const Region &region : regions_)
    if ((region.kind & kind) && addr < region.hi && addr + bytes > region.lo) return region.resp;
  return 0;
}

bool Testbench::protected_range(uint64_t addr, uint64_t bytes) const {
  for (const Region &region : regions_)
    if (region.kind == 4 && addr < region.hi && addr + bytes > region.lo) return true;
  return false;
}

// One clock cycle: drive inputs, sample the handshakes, then the rising edge
void Testbench::cycle() {
  drive();
  top_->clk = 0;
  top_->eval();
  sample();
  if (model_reset_due_ && time_ >= reset_low_since_ + 1) reset_model();
  if (apb_done_ && psel_ && drop_after_done_) {
    psel_ = penable_ = false;
    apply_apb();
  }
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  time_++;
  if (settings_.progress && time_ % settings_.progress == 0)
    std::printf("progress: cycle %" PRIu64 ", %" PRIu64 " beats taken, %u summaries, %u records checked\n",
                time_, beats_accepted_, frames_done_, records_checked_);
  if (time_ - last_progress_ > settings_.watchdog) {
    char state[256];
    std::snprintf(state, sizeof state,
                  "; %" PRIu64 " beats accepted, %zu queued, tvalid %d tready %d tuser 0x%04x, "
                  "%u reads and %u writes outstanding, %zu addresses and %zu W beats waiting, "
                  "%zu responses due, %u frames admitted by the model",
                  beats_accepted_, stream_queue_.size(), stream_valid_, top_->s_axis_tready,
                  stream_beat_.user, reads_outstanding_, writes_outstanding_, aw_queue_.size(),
                  w_queue_.size(), b_pending_.size() + (b_valid_ ? 1 : 0),
                  mrs_model_frame_count(model_));
    std::string waiting;
    for (const WriteBurst &burst : aw_queue_) {
      char text[96];
      std::snprintf(text, sizeof text, "; write id %u at 0x%" PRIx64 " of %u beats waits for W",
                    burst.id, burst.addr, burst.len + 1);
      waiting += text;
    }
    // Print the watchdog whatever the number of earlier errors
    errors_++;
    std::printf("ERROR at cycle %" PRIu64 ": watchdog: no progress at the ports for %" PRIu64
                " cycles%s%s\n", time_, settings_.watchdog, state, waiting.c_str());
    std::printf("0 passed, 1 failed\n");
    std::exit(1);
  }
}

void Testbench::drive() {
  top_->rst_n = rst_n_;
  top_->axi_rst_n = axi_rst_n_;

  // Stream source with random gaps
  if (!stream_valid_ && !stream_queue_.empty()) {
    std::uniform_real_distribution<double> coin(0, 1);
    if (coin(rng_) >= settings_.stream_gap) {
      stream_beat_ = stream_queue_.front();
      stream_queue_.pop_front();
      stream_valid_ = true;
    }
  }
  top_->s_axis_tvalid = stream_valid_;
  top_->s_axis_tdata = stream_valid_ ? stream_beat_.data : 0;
  top_->s_axis_tuser = stream_valid_ ? stream_beat_.user : 0;
  top_->s_axis_tlast = stream_valid_ ? stream_beat_.last : 0;

  // Memory side: ready with random backpressure
  std::uniform_real_distribution<double> coin(0, 1);
  top_->m_axi_awready = coin(rng_) < settings_.aw_ready;
  top_->m_axi_wready = coin(rng_) < settings_.w_ready;
  top_->m_axi_arready = coin(rng_) < settings_.ar_ready;

  // Write responses, earliest due first
  if (!b_valid_) {
    int best = -1;
    for (size_t k = 0; k < b_pending_.size(); k++)
      if (b_pending_[k].time <= time_ && (best < 0 || b_pending_[k].time < b_pending_[best].time))
        best = static_cast<int>(k);
    if (best >= 0) {
      b_current_ = b_pending_[best];
      b_pending_.erase(b_pending_.begin() + best);
      b_valid_ = true;
    }
  }
  top_->m_axi_bvalid = b_valid_;
  top_->m_axi_bid = b_valid_ ? b_current_.id : 0;
  top_->m_axi_bresp = b_valid_ ? b_current_.resp : 0;

  // Read data, interleaved across IDs, oldest burst of each ID first
  if (!r_valid_ && coin(rng_) >= settings_.r_gap) {
    std::vector<size_t> eligible;
    std::vector<uint32_t> seen;
    for (size_t k = 0; k < r_pending_.size(); k++) {
      const uint32_t id = r_pending_[k].id;
      if (std::find(seen.begin(), seen.end(), id) != seen.end()) continue;
      seen.push_back(id);
      if (r_pending_[k].time <= time_) eligible.push_back(k);
    }
    if (!eligible.empty()) {
      std::uniform_int_distribution<size_t> pick(0, eligible.size() - 1);
      r_current_ = eligible[pick(rng_)];
      r_valid_ = true;
    }
  }
  top_->m_axi_rvalid = r_valid_;
  if (r_valid_) {
    const ReadBurst &burst = r_pending_[r_current_];
    top_->m_axi_rid = burst.id;
    top_->m_axi_rresp = burst.resp;
    top_->m_axi_rlast = burst.beat == burst.len;
    for (int w = 0; w < 8; w++) {
      uint32_t word;
      std::memcpy(&word, &burst.data[burst.beat * 32 + 4 * w], 4);
      top_->m_axi_rdata[w] = word;
    }
  } else {
    top_->m_axi_rid = 0;
    top_->m_axi_rresp = 0;
    top_->m_axi_rlast = 0;
    for (int w = 0; w < 8; w++) top_->m_axi_rdata[w] = 0;
  }
}

void Testbench::check_request(const char *channel, uint64_t addr, uint32_t id, uint32_t len,
                              uint32_t size, uint32_t burst, bool write) {
  char text[256];
  if (burst != 1 || size != 5) {
    std::snprintf(text, sizeof text, "%s id %u: burst %u size %u, not INCR of 32-byte beats",
                  channel, id, burst, size);
    fail(text);
  }
  if (addr & 31) {
    std::snprintf(text, sizeof text, "%s id %u: address 0x%" PRIx64 " not beat aligned", channel,
                  id, addr);
    fail(text);
  }
  if ((addr & 0xFFF) + uint64_t(len + 1) * 32 > 4096) {
    std::snprintf(text, sizeof text, "%s id %u: burst at 0x%" PRIx64 " of %u beats crosses 4 KB",
                  channel, id, addr, len + 1);
    fail(text);
  }
  const bool id_ok = write ? (id == 0 || id == 2 || id == 4) : (id == 1 || id == 3);
  const bool length_ok = write ? len + 1 == kBurstBeats[id] : read_length(addr, id, len + 1);
  if (!id_ok || !length_ok) {
    std::snprintf(text, sizeof text, "%s id %u: %u beats is not a transfer of that client",
                  channel, id, len + 1);
    fail(text);
  }
}

// Slot and configuration of the last frame that the model admitted in each slot
std::vector<Testbench::Context> Testbench::recent_contexts() const {
  std::vector<Context> recent;
  const uint32_t count = mrs_model_frame_count(model_);
  for (uint32_t back = 1; back <= 2 && back <= count; back++) {
    Context context;
    context.slot = (count - back) & 1;
    if (mrs_model_frame_config(model_, count - back, context.cfg.data()))
      recent.push_back(context);
  }
  return recent;
}

// Configurations of the recent frames whose cube buffers hold addr, newest
// first. The model admits a frame only when the frame before it in the slot is
// done, so every transfer belongs to the newest frame of its slot. While the
// port guard drains after a reset, the frames from before the reset count too.
std::vector<std::array<uint32_t, MRS_CFG_WORDS>> Testbench::buffer_contexts(uint64_t addr) const {
  std::vector<std::array<uint32_t, MRS_CFG_WORDS>> found;
  std::vector<Context> candidates = recent_contexts();
  if (drain_) candidates.insert(candidates.end(), epoch_contexts_.begin(), epoch_contexts_.end());
  for (const Context &context : candidates) {
    const auto &cfg = context.cfg;
    auto base = [&](int lo) {
      return (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u);
    };
    const uint64_t rc = base(context.slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
    const uint64_t dc = base(context.slot ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
    if ((addr >= rc && addr < rc + MRS_CUBE_BYTES) || (addr >= dc && addr < dc + MRS_CUBE_BYTES))
      found.push_back(cfg);
  }
  return found;
}

// Length of a tile or snapshot read, which passes when it suits the format
// and geometry of any recent frame of the buffer. Without one, the 16-bit
// lengths apply.
bool Testbench::read_length(uint64_t addr, uint32_t id, uint32_t beats) const {
  auto contexts = buffer_contexts(addr);
  if (contexts.empty()) contexts.emplace_back();
  for (const auto &cfg : contexts) {
    if (!(cfg[MRS_CFG_CUBE_FORMAT] & 1)) {
      if (id == 1 ? beats == kBurstBeats[1] : beats <= kBurstBeats[3]) return true;
      continue;
    }
    const int lo = id == 1 ? MRS_CFG_RC_BASE0_LO : MRS_CFG_DC_BASE0_LO;
    const uint64_t base0 = (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u);
    const uint64_t base1 = (uint64_t(cfg[lo + 3] & 0xFF) << 32) | (cfg[lo + 2] & 0xFFFFF000u);
    const uint64_t base = (addr >= base0 && addr < base0 + MRS_CUBE_BYTES) ? base0 : base1;
    const uint64_t offset = addr - base;
    if (id == 1) {
      // Bursts of 32 loops, one 4 KB page each
      const uint32_t n_loop = cfg[MRS_CFG_N_LOOP];
      const uint32_t first = uint32_t((offset % 16384) / 4096) * 32;
      if (offset % 4096 == 0 && first < n_loop &&
          beats == 4 * std::min<uint32_t>(32, n_loop - first))
        return true;
    } else {
      // One snapshot of ceil(N_tx / 4) groups, split at a 4 KB boundary
      const uint64_t snap_bytes = 128 * ((cfg[MRS_CFG_N_TX] + 3) / 4);
      const uint64_t start = offset - offset % 384;
      const uint64_t page_end = (((base + start) | 0xFFF) + 1) - base;
      if (offset == start && beats * 32ull == std::min(start + snap_bytes, page_end) - start)
        return true;
      if (offset != start && (addr & 0xFFF) == 0 && beats * 32ull == start + snap_bytes - offset)
        return true;
    }
  }
  return false;
}

// Exponents of BFP cube writes, and the rules every written block keeps. While
// the guard drains after a reset a write can still belong to a frame from before
// it, so a write is taken only when every frame whose buffers hold it is in the
// BFP format.
void Testbench::count_exponents(uint64_t addr, uint32_t id, const uint8_t *data, uint32_t beats) {
  if (id != 0 && id != 2) return;
  const auto contexts = buffer_contexts(addr);
  if (contexts.empty()) return;
  for (const auto &cfg : contexts)
    if (!(cfg[MRS_CFG_CUBE_FORMAT] & 1)) return;
  for (uint32_t k = 0; k < beats; k++) {
    uint32_t header;
    std::memcpy(&header, data + 32 * k, 4);
    bfp_exponents_[header & 0xF]++;
    if ((header & 0xF) > 9 || (header >> 7) != 0) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "BFP block written at 0x%" PRIx64 " (id %u) with exponent %u and reserved 0x%x",
                    addr + 32 * k, id, header & 0xF, header >> 7);
      fail(text);
    }
  }
}

void Testbench::sample() {
  char text[256];

  // Ports held while in reset
  // Track the reset window: n is the first cycle with a reset input low, m the
  // first with both high again
  const bool any_low = !rst_n_ || !axi_rst_n_;
  if (any_low && !in_reset_) {
    in_reset_ = true;
    reset_low_since_ = time_;
    axi_in_reset_ = false;
  }
  if (!axi_rst_n_) axi_in_reset_ = true;
  if (!any_low && in_reset_) {
    in_reset_ = false;
    reset_high_since_ = time_;
    if (axi_in_reset_) axi_reset_end_ = time_;
  }
  const uint64_t n = reset_low_since_, m = in_reset_ ? ~0ull : reset_high_since_;
  char port_text[200];
  if (time_ >= n + 2 && time_ <= m + 1 &&
      (top_->s_axis_tready || top_->pready || top_->irq ||
       (time_ <= m && (top_->pslverr || top_->prdata)))) {
    std::snprintf(port_text, sizeof port_text,
                  "in reset (cycle n+%" PRIu64 "): tready %d pready %d pslverr %d prdata 0x%x irq %d",
                  time_ - n, top_->s_axis_tready, top_->pready, top_->pslverr, top_->prdata,
                  top_->irq);
    fail(port_text);
  }
  const bool valid_out = top_->m_axi_awvalid || top_->m_axi_wvalid || top_->m_axi_arvalid;
  if ((!axi_rst_n_ && (valid_out || top_->m_axi_rready || top_->m_axi_bready)) ||
      (axi_rst_n_ && time_ == axi_reset_end_ && valid_out)) {
    std::snprintf(port_text, sizeof port_text,
                  "AXI outputs %s axi_rst_n: awvalid %d wvalid %d arvalid %d rready %d bready %d",
                  axi_rst_n_ ? "in the first cycle after" : "while", top_->m_axi_awvalid,
                  top_->m_axi_wvalid, top_->m_axi_arvalid, top_->m_axi_rready,
                  top_->m_axi_bready);
    fail(port_text);
  }
  if (axi_rst_n_ && time_ > axi_reset_end_ && (!top_->m_axi_rready || !top_->m_axi_bready)) {
    if (ready_reported_ != time_ - 1) fail("rready or bready low out of reset");
    ready_reported_ = time_;
  }

  // VALID held until READY with a stable payload
  if (axi_rst_n_) {
    if (aw_prev_.pending &&
        (!top_->m_axi_awvalid || top_->m_axi_awaddr != aw_prev_.addr ||
         top_->m_axi_awid != aw_prev_.id || top_->m_axi_awlen != aw_prev_.len))
      fail("AW dropped or changed before awready");
    if (ar_prev_.pending &&
        (!top_->m_axi_arvalid || top_->m_axi_araddr != ar_prev_.addr ||
         top_->m_axi_arid != ar_prev_.id || top_->m_axi_arlen != ar_prev_.len))
      fail("AR dropped or changed before arready");
    if (w_prev_.pending) {
      bool same = top_->m_axi_wvalid && top_->m_axi_wstrb == w_prev_.strobe &&
                  top_->m_axi_wlast == w_prev_.last;
      for (int w = 0; w < 8; w++) same = same && top_->m_axi_wdata[w] == w_prev_.data[w];
      if (!same) fail("W dropped or changed before wready");
    }
  }
  aw_prev_.pending = axi_rst_n_ && top_->m_axi_awvalid && !top_->m_axi_awready;
  aw_prev_.addr = top_->m_axi_awaddr;
  aw_prev_.id = top_->m_axi_awid;
  aw_prev_.len = top_->m_axi_awlen;
  ar_prev_.pending = axi_rst_n_ && top_->m_axi_arvalid && !top_->m_axi_arready;
  ar_prev_.addr = top_->m_axi_araddr;
  ar_prev_.id = top_->m_axi_arid;
  ar_prev_.len = top_->m_axi_arlen;
  w_prev_.pending = axi_rst_n_ && top_->m_axi_wvalid && !top_->m_axi_wready;
  w_prev_.strobe = top_->m_axi_wstrb;
  w_prev_.last = top_->m_axi_wlast;
  for (int w = 0; w < 8; w++) w_prev_.data[w] = top_->m_axi_wdata[w];

  // APB completion, ahead of a beat in the same cycle unless it is a commit that
  // finds the set not armed
  bool apb_done = psel_ && penable_ && top_->pready;
  const bool beat_done = stream_valid_ && top_->s_axis_tready;
  const bool late_commit = apb_done && pwrite_ && (paddr_ & 0xFFFC) == MRS_REG_CTRL &&
                           (pwdata_ & 1) && (pstrb_ & 1) && !mrs_model_armed(model_);
  auto finish_apb = [&]() {
    apb_rdata_ = top_->prdata;
    apb_slverr_ = top_->pslverr;
    apb_done_ = true;
    if (pwrite_) {
      const int expected = mrs_model_apb_write(model_, paddr_, pwdata_, pstrb_);
      if (expected != apb_slverr_) {
        std::snprintf(text, sizeof text, "APB write 0x%03x = 0x%08x: pslverr %d, model %d",
                      paddr_, pwdata_, apb_slverr_, expected);
        fail(text);
      }
      if ((paddr_ & 0xFFFC) == MRS_REG_RING_TAIL && !apb_slverr_)
        ring_tail_register_ = pwdata_;
      if ((paddr_ & 0xFFFC) == MRS_REG_CTRL && (pwdata_ & 1) && !apb_slverr_) commit_seen = true;
    } else {
      uint32_t expected_data;
      const int expected = mrs_model_apb_read(model_, paddr_, &expected_data);
      apb_model_rdata_ = expected_data;
      if (expected != apb_slverr_) {
        std::snprintf(text, sizeof text, "APB read 0x%03x: pslverr %d, model %d", paddr_,
                      apb_slverr_, expected);
        fail(text);
      }
      if ((paddr_ & 0xFFFC) == MRS_REG_IRQ_STATUS && irq_check_) {
        const bool expected_irq = (top_->prdata & irq_enable_) != 0;
        if (expected_irq != bool(top_->irq) && expected_irq != irq_before_) {
          std::snprintf(text, sizeof text, "irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x",
                        top_->irq, top_->prdata, irq_enable_);
          fail(text);
        }
      }
    }
    if (pwrite_ && (paddr_ & 0xFFFC) == MRS_REG_IRQ_ENABLE && !apb_slverr_)
      irq_enable_ = pwdata_ & 0x3F;
  };
  if (apb_done && !late_commit) finish_apb();

  // Cycles in which the stream is held back
  if (stream_valid_ && !top_->s_axis_tready) {
    stall_cycles_++;
    longest_stall_ = std::max(longest_stall_, ++stall_run_);
  } else {
    stall_run_ = 0;
  }

  // Stream beat
  if (beat_done) {
    if (in_reset_ && time_ >= reset_low_since_ + 2) fail("stream beat accepted in reset");
    mrs_model_stream_beat(model_, stream_beat_.data, stream_beat_.user, stream_beat_.last);
    stream_valid_ = false;
    beats_accepted_++;
    last_beat_time = time_;
    if (first_beat_after_reset == 0 && !in_reset_ && time_ >= reset_high_since_)
      first_beat_after_reset = time_;
    progress();
  }
  if (apb_done && late_commit) finish_apb();

  // Requests the guard may let through while it drains
  if (reset_started_ || (in_reset_ && time_ == reset_low_since_ + 1)) {
    held_aw_ = held_aw_ || top_->m_axi_awvalid;
    held_ar_ = held_ar_ || top_->m_axi_arvalid;
    reset_started_ = false;
  }

  // Address channels
  if (axi_rst_n_ && top_->m_axi_awvalid && top_->m_axi_awready) {
    progress();
    check_request("AW", top_->m_axi_awaddr, top_->m_axi_awid, top_->m_axi_awlen,
                  top_->m_axi_awsize, top_->m_axi_awburst, true);
    write_beats[top_->m_axi_awid & 15] += top_->m_axi_awlen + 1u;
    WriteBurst burst;
    burst.addr = top_->m_axi_awaddr;
    burst.id = top_->m_axi_awid;
    burst.len = top_->m_axi_awlen;
    burst.beats = 0;
    burst.old_epoch = drain_ || !rst_n_;
    burst.ring_index = -1;
    if (drain_ || !rst_n_) {
      if (held_aw_)
        held_aw_ = false;
      else
        fail("new write address while the port guard drains");
    } else {
      if (!commit_seen) {
        std::snprintf(text, sizeof text, "write to 0x%" PRIx64 " before the first commit",
                      burst.addr);
        fail(text);
      }
      if (burst.id == kRingId) {
        const uint64_t k = ring_writes_issued_++;
        burst.ring_index = static_cast<int64_t>(k);
        const uint64_t expected =
            ring_base_ + (k & ((uint64_t(1) << ring_size_log_) - 1)) * 32;
        if (burst.addr != expected) {
          std::snprintf(text, sizeof text, "ring entry %" PRIu64 " written at 0x%" PRIx64
                        ", expected 0x%" PRIx64, k, burst.addr, expected);
          fail(text);
        }
        if (uint32_t(k) - ring_tail_register_ >= (1u << ring_size_log_)) {
          std::snprintf(text, sizeof text, "ring entry %" PRIu64 " written with RING_TAIL %u",
                        k, ring_tail_register_);
          fail(text);
        }
      }
    }
    writes_outstanding_++;
    if (writes_outstanding_ > 32) fail("more than 32 writes outstanding");
    w_beats_owed_ += static_cast<int64_t>(burst.len) + 1;
    writes_in_flight_.push_back({burst.addr, burst.addr + uint64_t(burst.len + 1) * 32});
    aw_queue_.push_back(std::move(burst));
    complete_writes();
  }
  if (axi_rst_n_ && top_->m_axi_wvalid && top_->m_axi_wready) {
    progress();
    WBeat beat;
    for (int w = 0; w < 8; w++) beat.data[w] = top_->m_axi_wdata[w];
    beat.strobe = top_->m_axi_wstrb;
    beat.last = top_->m_axi_wlast;
    w_queue_.push_back(beat);
    w_beats_owed_--;
    complete_writes();
  }
  if (axi_rst_n_ && top_->m_axi_arvalid && top_->m_axi_arready) {
    progress();
    check_request("AR", top_->m_axi_araddr, top_->m_axi_arid, top_->m_axi_arlen,
                  top_->m_axi_arsize, top_->m_axi_arburst, false);
    read_beats[top_->m_axi_arid & 15] += top_->m_axi_arlen + 1u;
    ReadBurst burst;
    burst.addr = top_->m_axi_araddr;
    burst.id = top_->m_axi_arid;
    burst.len = top_->m_axi_arlen;
    burst.beat = 0;
    const uint64_t bytes = uint64_t(burst.len + 1) * 32;
    if (drain_ || !rst_n_) {
      if (held_ar_)
        held_ar_ = false;
      else
        fail("new read address while the port guard drains");
    }
    for (const auto &range : writes_in_flight_) {
      if (burst.addr < range.second && burst.addr + bytes > range.first) {
        std::snprintf(text, sizeof text,
                      "read of 0x%" PRIx64 " (id %u) while a write to it is in flight",
                      burst.addr, burst.id);
        fail(text);
        break;
      }
    }
    burst.resp = region_resp(burst.addr, bytes, 1);
    burst.data.resize(bytes);
    memory_.read(burst.addr, burst.data.data(), bytes);
    corrupt_beats(burst.addr, burst.data.data(), burst.len + 1);
    const uint64_t due = std::max<uint64_t>(time_ + latency(), r_last_time_[burst.id] + 1);
    r_last_time_[burst.id] = due;
    burst.time = due;
    r_pending_.push_back(std::move(burst));
    reads_outstanding_++;
    if (reads_outstanding_ > 32) fail("more than 32 reads outstanding");
  }

  // Response channels
  if (b_valid_ && top_->m_axi_bready) {
    progress();
    b_valid_ = false;
    writes_outstanding_--;
    for (auto it = writes_in_flight_.begin(); it != writes_in_flight_.end(); ++it) {
      if (it->first == b_current_.addr) {
        writes_in_flight_.erase(it);
        break;
      }
    }
    if (b_current_.ring_index >= 0 && !b_current_.old_epoch) ring_write_done(b_current_);
  }
  if (r_valid_ && top_->m_axi_rready) {
    progress();
    ReadBurst &burst = r_pending_[r_current_];
    r_valid_ = false;
    if (burst.beat == burst.len) {
      r_pending_.erase(r_pending_.begin() + r_current_);
      reads_outstanding_--;
    } else {
      burst.beat++;
    }
  }

  // The guard finishes draining once nothing is owed
  if (drain_ && rst_n_ && reads_outstanding_ == 0 && writes_outstanding_ == 0 &&
      w_beats_owed_ == 0 && aw_queue_.empty())
    drain_ = false;
  irq_before_ = top_->irq;
}

void Testbench::complete_writes() {
  char text[256];
  while (!aw_queue_.empty() && w_queue_.size() >= aw_queue_.front().len + 1) {
    WriteBurst burst = std::move(aw_queue_.front());
    aw_queue_.pop_front();
    const uint32_t beats = burst.len + 1;
    std::vector<uint8_t> data(beats * 32), strobe(beats * 32);
    bool zero_strobes = true;
    for (uint32_t k = 0; k < beats; k++) {
      const WBeat beat = w_queue_.front();
      w_queue_.pop_front();
      if (beat.last != (k == beats - 1)) {
        std::snprintf(text, sizeof text, "WLAST %u on beat %u of a %u-beat burst (id %u)",
                      beat.last, k, beats, burst.id);
        fail(text);
      }
      if (beat.strobe != 0xFFFFFFFFu && !(beat.strobe == 0 && burst.old_epoch)) {
        std::snprintf(text, sizeof text, "WSTRB 0x%08x on a burst to 0x%" PRIx64, beat.strobe,
                      burst.addr);
        fail(text);
      }
      if (beat.strobe) zero_strobes = false;
      std::memcpy(&data[k * 32], beat.data.data(), 32);
      for (int b = 0; b < 32; b++) strobe[k * 32 + b] = (beat.strobe >> b) & 1;
    }

    // Store unless the region answers with an error or is preloaded
    const uint64_t bytes = uint64_t(beats) * 32;
    const uint32_t resp = region_resp(burst.addr, bytes, 2);
    if (!resp && !protected_range(burst.addr, bytes))
      memory_.write(burst.addr, data.data(), bytes, strobe.data());
    if (!zero_strobes && !burst.old_epoch) {
      memory_writes_after_reset++;
      count_exponents(burst.addr, burst.id, data.data(), beats);
      cover_write(burst.id, burst.addr, data.data(), bytes);
    }

    // A failed ring write is checked here, since memory will not hold it
    if (burst.ring_index >= 0 && resp) {
      uint32_t expected[MRS_ENTRY_WORDS];
      const uint32_t *words = reinterpret_cast<const uint32_t *>(data.data());
      if (!mrs_model_entry(model_, static_cast<uint32_t>(burst.ring_index), expected)) {
        fail("ring entry " + std::to_string(burst.ring_index) + " written, model has none");
      } else if (std::memcmp(expected, words, 32) != 0) {
        note_fields(words, expected);
        fail("failed ring entry " + std::to_string(burst.ring_index) + ": " +
             describe_entry(words) + ", model " + describe_entry(expected));
      }
    }

    Response response;
    response.id = burst.id;
    response.resp = resp;
    response.old_epoch = burst.old_epoch;
    response.ring_index = burst.ring_index;
    response.addr = burst.addr;
    response.bytes = bytes;
    const uint64_t due = std::max<uint64_t>(time_ + latency(), b_last_time_[burst.id] + 1);
    b_last_time_[burst.id] = due;
    response.time = due;
    b_pending_.push_back(response);
  }
}

void Testbench::ring_write_done(const Response &response) {
  const uint64_t k = static_cast<uint64_t>(response.ring_index);
  if (ring_failed_.size() <= k) ring_failed_.resize(k + 1, false);
  ring_failed_[k] = response.resp != 0;
  ring_responses_++;
  uint32_t words[MRS_ENTRY_WORDS];
  if (mrs_model_entry(model_, static_cast<uint32_t>(k), words) && (words[0] >> 30) == 2) {
    const uint32_t frame = words[0] & 0xFFFF;
    mrs_model_frame_done(model_, frame);
    frames_done_++;
    done_frames_.insert(frame);
    last_summary_time = time_;
    uint32_t info[4] = {0, 0, 0, 0};
    mrs_model_frame_info(model_, frame, info);
    std::printf("  frame %u done at cycle %" PRIu64 " (%u records%s)\n", frame, time_,
                (words[0] >> 16) & 0x1FFF,
                info[0] ? ", generated" : (info[2] ? ", tone on" : ""));
    if (info[2] && settings_.selftest_check) {
      compare_signatures(frame);
      stt_check_due_ = true;
      stt_due_time_ = time_;
    }
    write_signatures_.erase(frame);
    if (settings_.cube_check) check_cubes(frame);
    if (on_frame_done) on_frame_done(frame);
  }
}

// Reset

void Testbench::reset_begin(bool axi_too, bool block_too) {
  if (block_too) rst_n_ = false;
  if (axi_too) axi_rst_n_ = false;
  reset_started_ = true;
  model_reset_due_ = true;
  if (axi_too) {
    // The interconnect drops everything in flight
    aw_queue_.clear();
    w_queue_.clear();
    b_pending_.clear();
    r_pending_.clear();
    b_valid_ = r_valid_ = false;
    reads_outstanding_ = writes_outstanding_ = 0;
    w_beats_owed_ = 0;
    writes_in_flight_.clear();
    aw_prev_.pending = ar_prev_.pending = w_prev_.pending = false;
  }
  for (auto &burst : aw_queue_) burst.old_epoch = true;
  for (auto &response : b_pending_) response.old_epoch = true;
  if (b_valid_) b_current_.old_epoch = true;
  drain_ = true;
  ring_writes_issued_ = ring_responses_ = 0;
  ring_failed_.clear();
  ring_tail_ = ring_head_seen_ = 0;
  entries_.clear();
}

// The block enters reset in the cycle after a reset input is first low, so the
// model and the register copies kept here are cleared at the end of that cycle
void Testbench::reset_model() {
  epoch_contexts_ = recent_contexts();
  mrs_model_reset(model_);
  done_frames_.clear();
  write_signatures_.clear();
  stt_check_due_ = false;
  commit_seen = false;
  irq_enable_ = 0;
  ring_tail_register_ = 0;
  model_reset_due_ = false;
}

void Testbench::reset_block(uint32_t cycles, bool axi_too, bool block_too) {
  reset_begin(axi_too, block_too);
  for (uint32_t k = 0; k < cycles; k++) cycle();
  rst_n_ = axi_rst_n_ = true;
}

// APB

void Testbench::apb_transfer(bool write, uint32_t addr, uint32_t data, uint32_t strb,
                             int expect_err, uint32_t &rdata) {
  apb_active_ = true;
  psel_ = true;
  penable_ = false;
  pwrite_ = write;
  paddr_ = addr;
  pwdata_ = write ? data : 0;
  pstrb_ = write ? strb : 0;
  apb_done_ = false;
  apply_apb();
  cycle();
  penable_ = true;
  apply_apb();
  uint64_t start = time_;
  while (!apb_done_) {
    cycle();
    if (time_ - start > 100000) {
      fail("APB transfer never completed");
      break;
    }
  }
  psel_ = penable_ = false;
  apply_apb();
  apb_active_ = false;
  rdata = apb_rdata_;
  if (expect_err >= 0 && expect_err != int(apb_slverr_)) {
    char text[160];
    std::snprintf(text, sizeof text, "APB %s 0x%03x: pslverr %d, test expects %d",
                  write ? "write" : "read", addr, apb_slverr_, expect_err);
    fail(text);
  }
}

void Testbench::apply_apb() {
  top_->psel = psel_;
  top_->penable = penable_;
  top_->pwrite = pwrite_;
  top_->paddr = paddr_;
  top_->pwdata = pwdata_;
  top_->pstrb = pstrb_;
  top_->pprot = 0;
}

// A write whose first access cycle meets the reset: with access_in_reset false
// it is decided in the last cycle before the block enters reset, otherwise it
// waits and is decided in the first cycle after the reset
void Testbench::apb_write_over_reset(uint32_t addr, uint32_t data, uint32_t cycles, bool axi_too,
                                     bool block_too, bool access_in_reset) {
  apb_active_ = true;
  psel_ = true;
  penable_ = false;
  pwrite_ = true;
  paddr_ = addr;
  pwdata_ = data;
  pstrb_ = 0xF;
  apb_done_ = false;
  drop_after_done_ = true;
  apply_apb();
  if (access_in_reset) reset_begin(axi_too, block_too);
  cycle();
  penable_ = true;
  apply_apb();
  if (!access_in_reset) reset_begin(axi_too, block_too);
  for (uint32_t k = access_in_reset ? 1 : 0; k < cycles; k++) cycle();
  rst_n_ = axi_rst_n_ = true;
  const uint64_t start = time_;
  while (!apb_done_ && time_ - start < 1000) cycle();
  if (!apb_done_) fail("APB write held over reset never completed");
  psel_ = penable_ = false;
  apply_apb();
  drop_after_done_ = false;
  apb_active_ = false;
}

uint32_t Testbench::apb_read(uint32_t addr, int expect_err) {
  uint32_t data = 0;
  apb_transfer(false, addr, 0, 0, expect_err, data);
  return data;
}

void Testbench::apb_write(uint32_t addr, uint32_t data, int expect_err, uint32_t strb) {
  uint32_t unused;
  apb_transfer(true, addr, data, strb, expect_err, unused);
}

uint32_t Testbench::apb_read_checked(uint32_t addr) {
  const uint32_t data = apb_read(addr);
  if (data != apb_model_rdata_) {
    char text[160];
    std::snprintf(text, sizeof text, "register 0x%03x reads 0x%08x, model 0x%08x", addr, data,
                  apb_model_rdata_);
    fail(text);
  }
  return data;
}

void Testbench::write_table(uint32_t id, uint32_t set, const std::vector<uint32_t> &words,
                            int expect_err) {
  apb_write(MRS_REG_TBL_SEL, id | (set << 8));
  apb_write(MRS_REG_TBL_INDEX, 0);
  for (uint32_t word : words) apb_write(MRS_REG_TBL_DATA, word, expect_err);
}

void Testbench::write_config(const std::vector<std::pair<uint32_t, uint32_t>> &config) {
  for (const auto &entry : config) apb_write(entry.first, entry.second);
}

void Testbench::setup_ring(uint64_t base, uint32_t size_log) {
  apb_write(MRS_REG_RING_BASE_LO, static_cast<uint32_t>(base));
  apb_write(MRS_REG_RING_BASE_HI, static_cast<uint32_t>(base >> 32));
  apb_write(MRS_REG_RING_SIZE, size_log);
  ring_base_ = base;
  ring_size_log_ = size_log;
}

void Testbench::commit(int expect_err) { apb_write(MRS_REG_CTRL, 1, expect_err); }

// Stream

void Testbench::queue_beats(const std::vector<Beat> &beats) {
  stream_queue_.insert(stream_queue_.end(), beats.begin(), beats.end());
}

// Running with the ring consumer

// Consumer and self-test checks that run between the cycles of a wait
void Testbench::between_cycles() {
  if (in_consume_) return;
  if (time_ >= next_consume_) consume();
  if (stt_check_due_ && time_ >= stt_due_time_ + 4 && rst_n_ && axi_rst_n_ && !in_reset_) {
    stt_check_due_ = false;
    check_selftest_registers();
  }
}

void Testbench::run(uint64_t cycles) {
  const uint64_t end = time_ + cycles;
  while (time_ < end) {
    cycle();
    between_cycles();
  }
}

bool Testbench::run_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  const uint64_t end = time_ + limit;
  while (!done()) {
    if (time_ >= end) {
      fail(std::string("timed out waiting for ") + what);
      return false;
    }
    cycle();
    between_cycles();
  }
  return true;
}

// Injected-tone self-test

// Frame whose cube buffer holds a write: the newest frame of the buffer's slot that
// the model admitted, since a slot takes its next frame only once the last is done
int64_t Testbench::cube_frame(uint64_t addr, bool range_cube) const {
  const uint32_t count = mrs_model_frame_count(model_);
  for (uint32_t back = 1; back <= 2 && back <= count; back++) {
    const uint32_t frame = count - back;
    uint32_t cfg[MRS_CFG_WORDS];
    if (!mrs_model_frame_config(model_, frame, cfg)) continue;
    const int lo = range_cube ? (frame & 1 ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO)
                              : (frame & 1 ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
    const uint64_t base = (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u);
    if (addr >= base && addr < base + MRS_CUBE_BYTES) return frame & 0xFFFF;
  }
  return -1;
}

// Signatures of the cube units and records as they leave the port, in the order of
// their write addresses, which is each client's request order
void Testbench::cover_write(uint32_t id, uint64_t addr, const uint8_t *data, uint64_t bytes) {
  if (id == 0 || id == 2) {
    const int64_t frame = cube_frame(addr, id == 0);
    if (frame < 0) return;
    uint32_t &signature = write_signatures_[static_cast<uint32_t>(frame)][id == 0 ? 0 : 1];
    signature = mrs_crc32(signature, data, bytes);
  } else if (id == kRingId && bytes == 32) {
    uint32_t words[MRS_ENTRY_WORDS];
    std::memcpy(words, data, 32);
    if ((words[0] >> 30) != 1) return;
    const uint32_t frame = words[0] & 0xFFFF;
    words[0] &= ~0x1FFFFFFFu;
    uint32_t &signature = write_signatures_[frame][2];
    signature = mrs_crc32(signature, reinterpret_cast<const uint8_t *>(words), 32);
  }
}

// Signatures of the writes seen at the port against the model's
void Testbench::compare_signatures(uint32_t frame) {
  uint32_t expected[3];
  if (!mrs_model_frame_signatures(model_, frame, expected)) {
    fail("frame " + std::to_string(frame) + " done, model has no signatures");
    return;
  }
  static const char *const kNames[3] = {"range-cube", "Doppler-cube", "records"};
  const std::array<uint32_t, 3> seen = write_signatures_[frame];
  for (int n = 0; n < 3; n++) {
    if (seen[n] == expected[n]) continue;
    char text[160];
    std::snprintf(text, sizeof text,
                  "frame %u %s writes at the port give signature 0x%08x, model 0x%08x", frame,
                  kNames[n], seen[n], expected[n]);
    fail(text);
  }
}

void Testbench::request_selftest(int expect_err) {
  const uint32_t hold = mrs_model_register(model_, MRS_REG_CTRL) & (1u << MRS_CTRL_ANGLE_HOLD);
  std::printf("self-test request at cycle %" PRIu64 ", %u frames admitted\n", time_,
              mrs_model_frame_count(model_));
  apb_write(MRS_REG_CTRL, (1u << MRS_CTRL_SELFTEST) | hold, expect_err);
}

bool Testbench::frame_generated(uint32_t frame) const {
  uint32_t info[4] = {0, 0, 0, 0};
  return mrs_model_frame_info(model_, frame, info) && info[0];
}

bool Testbench::wait_frame_done(uint32_t frame, uint64_t limit) {
  const std::string what = "the summary of frame " + std::to_string(frame);
  return run_until([&] { return frame_done_seen(frame); }, limit, what.c_str());
}

bool Testbench::wait_admitted(uint32_t count, uint64_t limit) {
  const std::string what = std::to_string(count) + " frames admitted";
  return run_until([&] { return mrs_model_frame_count(model_) >= count; }, limit, what.c_str());
}

// STT registers and the SELFTEST interrupt bit against the model
void Testbench::check_selftest_registers() {
  const uint32_t status = apb_read_checked(MRS_REG_STT_STATUS);
  const uint32_t rc = apb_read_checked(MRS_REG_STT_SIG_RC);
  const uint32_t dc = apb_read_checked(MRS_REG_STT_SIG_DC);
  const uint32_t rec = apb_read_checked(MRS_REG_STT_SIG_REC);
  const uint32_t irq = apb_read(MRS_REG_IRQ_STATUS, 0);
  const uint32_t bit = 1u << MRS_IRQ_SELFTEST;
  if ((irq & bit) != (apb_model_rdata_ & bit)) {
    char text[160];
    std::snprintf(text, sizeof text, "IRQ_STATUS.SELFTEST %u, model %u",
                  (irq >> MRS_IRQ_SELFTEST) & 1, (apb_model_rdata_ >> MRS_IRQ_SELFTEST) & 1);
    fail(text);
  }
  std::printf("  self-test of frame %u: STT_STATUS 0x%08x, signatures 0x%08x 0x%08x 0x%08x\n",
              status & 0xFFFF, status, rc, dc, rec);
}

bool Testbench::ring_idle() const {
  return ring_tail_ == mrs_model_entry_count(model_) && ring_responses_ == ring_writes_issued_;
}

void Testbench::consume() {
  in_consume_ = true;
  next_consume_ = time_ + settings_.consumer_interval;
  if (!commit_seen || !rst_n_) {
    in_consume_ = false;
    return;
  }
  char text[256];

  // Read the head as software would, then the entries below it
  const uint32_t head = apb_read(MRS_REG_RING_HEAD, 0);
  if (uint32_t(head - ring_head_seen_) > 0x80000000u) {
    std::snprintf(text, sizeof text, "RING_HEAD went back from %u to %u", ring_head_seen_, head);
    fail(text);
  }
  if (head > ring_responses_) {
    std::snprintf(text, sizeof text, "RING_HEAD %u ahead of %" PRIu64 " ring write responses",
                  head, ring_responses_);
    fail(text);
  }
  ring_head_seen_ = head;
  const uint32_t available = head - ring_tail_;
  const uint32_t count = std::min<uint32_t>(available, settings_.consumer_batch);
  for (uint32_t n = 0; n < count; n++) {
    const uint32_t k = ring_tail_ + n;
    uint32_t words[MRS_ENTRY_WORDS], expected[MRS_ENTRY_WORDS];
    memory_.read(ring_base_ + (uint64_t(k) & ((1ull << ring_size_log_) - 1)) * 32,
                 reinterpret_cast<uint8_t *>(words), 32);
    if (!mrs_model_entry(model_, k, expected)) {
      fail("ring entry " + std::to_string(k) + " below RING_HEAD, model has none: " +
           describe_entry(words));
      continue;
    }
    const bool failed = k < ring_failed_.size() && ring_failed_[k];
    const bool identity = (words[0] & 0xFFFFFFFFu) == expected[0] &&
                          ((words[0] >> 30) == (expected[0] >> 30));
    if (failed) {
      if (identity) fail("failed ring entry " + std::to_string(k) + " accepted by its numbers");
      continue;
    }
    Entry entry{k, {}};
    std::memcpy(entry.words.data(), words, 32);
    entries_.push_back(entry);
    if (std::memcmp(words, expected, 32) != 0) {
      note_fields(words, expected);
      fail("ring entry " + std::to_string(k) + ": " + describe_entry(words) + "\n    model: " +
           describe_entry(expected));
    } else if ((words[0] >> 30) == 1) {
      records_checked_++;
    }
  }
  if (count) {
    ring_tail_ += count;
    apb_write(MRS_REG_RING_TAIL, ring_tail_, 0);
  }
  in_consume_ = false;
}

// Cube contents against the model

void Testbench::check_cubes(uint32_t frame) {
  uint32_t cfg[MRS_CFG_WORDS];
  if (!mrs_model_frame_config(model_, frame, cfg)) return;
  const uint32_t slot = frame & 1;
  auto base = [&](int lo) { return (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u); };
  const uint64_t rc_base = base(slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
  const uint64_t dc_base = base(slot ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
  const uint32_t n_tx = cfg[MRS_CFG_N_TX], n_loop = cfg[MRS_CFG_N_LOOP];
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE];
  uint32_t mismatches = 0, units = 0;
  const bool bfp = cfg[MRS_CFG_CUBE_FORMAT] & 1;
  uint8_t got[128], expected[128];
  auto compare = [&](uint64_t addr, const char *cube) {
    units++;
    memory_.read(addr, got, 128);
    mrs_model_mem_read(model_, addr, expected, 128);
    if (std::memcmp(got, expected, 128) != 0 && mismatches++ < 4) {
      char text[200];
      for (int s = 0; s < 32; s++) {
        uint32_t g, e;
        std::memcpy(&g, got + 4 * s, 4);
        std::memcpy(&e, expected + 4 * s, 4);
        if (g != e) {
          if (bfp)
            std::snprintf(text, sizeof text,
                          "frame %u %s unit at 0x%" PRIx64 " beat %d word %d: 0x%08x, model 0x%08x",
                          frame, cube, addr, s / 8, s % 8, g, e);
          else
            std::snprintf(text, sizeof text,
                          "frame %u %s unit at 0x%" PRIx64 " sample %d: 0x%08x, model 0x%08x",
                          frame, cube, addr, s, g, e);
          fail(text);
          break;
        }
      }
    }
  };
  if (bfp) {
    // Units of slot pairs and of groups of four slots, in the first half of each buffer
    for (uint32_t b = 0; b < n_range / 2; b++)
      for (uint32_t p = 0; p < (n_tx + 1) / 2; p++)
        for (uint32_t l = 0; l < n_loop; l++)
          compare(rc_base + ((uint64_t(b) * 6 + p) * 128 + l) * 128, "BFP range cube");
    for (uint32_t r = 0; r < n_range; r++)
      for (uint32_t d = 0; d < 128; d++)
        for (uint32_t q = 0; q < (n_tx + 3) / 4; q++)
          compare(dc_base + (uint64_t(r) * 128 + d) * 384 + 128 * q, "BFP Doppler cube");
  } else {
    for (uint32_t b = 0; b < n_range / 2; b++)
      for (uint32_t t = 0; t < n_tx; t++)
        for (uint32_t l = 0; l < n_loop; l++)
          compare(rc_base + ((uint64_t(b) * 12 + t) * 128 + l) * 128, "range cube");
    for (uint32_t r = 0; r < n_range; r++)
      for (uint32_t d = 0; d < 128; d++)
        for (uint32_t g = 0; g < (n_tx + 1) / 2; g++)
          compare(dc_base + ((uint64_t(r) * 128 + d) * 192 + 32 * g) * 4, "Doppler cube");
  }
  std::printf("  frame %u %s cubes: %u units compared, %u differ\n", frame,
              bfp ? "BFP" : "16-bit", units, mismatches);
}

void Testbench::check_registers_against_model(const std::vector<uint32_t> &addrs) {
  for (uint32_t addr : addrs) apb_read_checked(addr);
}

// Beats of every AXI ID issued on the port since the start
void Testbench::report_traffic() const {
  std::printf("AXI traffic in beats:");
  for (uint32_t id = 0; id < 5; id++) {
    std::printf(" id %u read %" PRIu64 " write %" PRIu64 ";", id, read_beats[id], write_beats[id]);
  }
  std::printf("\n");
}

}  // namespace mrs_tb
