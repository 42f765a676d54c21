// Block model: registers, tables, stream, frame stages and ring

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <memory>
#include <unordered_map>
#include <vector>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

const uint32_t kId = 0x4D520105;

const uint32_t kCfgReset[MRS_CFG_WORDS] = {
    12, 128, 256, 256, 256, 0xFE, 0x3F, 0, 0x12084110, 0x0A00, 1311, 342, 16384, 2048, 0,
    0xFFFFFFFF,
    0,  0,   0,   0,   0,   0,    0,    0,    0,   0,   1,   0x0400,
    0x0800, 1311, 304, 16384};

const uint32_t kCfgMask[MRS_CFG_WORDS] = {
    0xF,    0xFF,   0x1FF, 0x1FF, 0xFFFF,     0xFF,       0x7F, 0x1,
    0x1F0FF331, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0x1FFF, 0xF01, 0xFFFFFFFF,
    0xFFFFF000, 0xFF, 0xFFFFF000, 0xFF, 0xFFFFF000, 0xFF, 0xFFFFF000, 0xFF,
    0x1, 0x1, 0xF, 0xFFFF, 0xF01, 0xFFFF, 0xFFFF, 0xFFFF};

const uint32_t kVelReset[MRS_VEL_WORDS] = {0x0F00, 0x4000, 0x4000, 0, 0, 0x1000, 0, 0x0100};
const uint32_t kVelMask[MRS_VEL_WORDS] = {0xF01,  0xFFFF, 0xFFFF, 0xFFFF,
                                          0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};

const uint32_t kToneMask[MRS_TONE_WORDS] = {0x1F01,     0xFFFFFF,   0xFFFFFF,  0xFFFFFFFF,
                                            0x801F7FFF, 0x01FFFFFF, 0x7,       0xFFFFFFFF,
                                            0xFFFFFFFF, 0xFFFFFFFF};

const uint32_t kIrqMask = 0x3F;

// Small tables in the order of their sets: IDs 0 to 4, then the tone weights
const uint32_t kSmallTables = 6;

int small_index(uint32_t id) {
  if (id < 5) return static_cast<int>(id);
  return id == MRS_TBL_TONE_WEIGHT ? 5 : -1;
}

// Sparse byte memory of 4 KB pages, zero where never written
class Memory {
 public:
  void write(uint64_t addr, const uint8_t *data, uint64_t bytes) {
    while (bytes) {
      const uint64_t offset = addr & 0xFFF;
      const uint64_t chunk = std::min<uint64_t>(bytes, 4096 - offset);
      std::memcpy(page(addr >> 12).data() + offset, data, chunk);
      addr += chunk;
      data += chunk;
      bytes -= chunk;
    }
  }
  void read(uint64_t addr, uint8_t *data, uint64_t bytes) const {
    while (bytes) {
      const uint64_t offset = addr & 0xFFF;
      const uint64_t chunk = std::min<uint64_t>(bytes, 4096 - offset);
      auto found = pages_.find(addr >> 12);
      if (found == pages_.end())
        std::memset(data, 0, chunk);
      else
        std::memcpy(data, found->second->data() + offset, chunk);
      addr += chunk;
      data += chunk;
      bytes -= chunk;
    }
  }

 private:
  std::array<uint8_t, 4096> &page(uint64_t number) {
    auto &slot = pages_[number];
    if (!slot) {
      slot = std::make_unique<std::array<uint8_t, 4096>>();
      slot->fill(0);
    }
    return *slot;
  }
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, 4096>>> pages_;
};

struct Beat {
  uint64_t data;
  uint32_t user;
  bool last;
};

struct Range {
  uint64_t lo, hi;
  uint32_t kind;
};

struct Frame {
  uint32_t number = 0;
  uint32_t slot = 0;
  uint32_t cfg[MRS_CFG_WORDS] = {};
  uint32_t vel[MRS_VEL_WORDS] = {};
  uint32_t tone[MRS_TONE_WORDS] = {};
  bool generated = false;
  uint32_t stream_count = 0;
  bool aborted = false;
  bool tile_read_error = false;
  bool cube_write_error = false;
  bool format_error = false;
  uint32_t range_sat = 0;
  uint32_t doppler_sat = 0;
  uint32_t requests = 0;
  bool done = false;

  // Signatures, kept write data and the self-test result
  uint32_t signature[3] = {0, 0, 0};
  bool keep = false;
  std::vector<uint8_t> writes[3];
  bool summarized = false;
  bool reported = false;
  bool failed = false;
  uint32_t stt_status = 0;

  bool bfp() const { return cfg[MRS_CFG_CUBE_FORMAT] & 1; }
  bool ddm() const { return cfg[MRS_CFG_MIMO_MODE] & 1; }
  bool dmle() const { return cfg[MRS_CFG_DMLE_CTRL] & 1; }
  bool vel_on() const { return vel[MRS_VEL_CTRL] & 1; }
  bool tone_on() const { return generated || (tone[MRS_TONE_CTRL] & 1); }

  void cover(uint32_t kind, const void *data, size_t bytes) {
    const uint8_t *bytes_in = static_cast<const uint8_t *>(data);
    signature[kind] = crc32_update(signature[kind], bytes_in, bytes);
    if (keep) writes[kind].insert(writes[kind].end(), bytes_in, bytes_in + bytes);
  }
};

uint32_t sat16(uint32_t value) { return value > 0xFFFF ? 0xFFFF : value; }

}  // namespace

struct mrs_model {
  // Registers
  uint32_t pending[MRS_CFG_WORDS];
  uint32_t armed_cfg[MRS_CFG_WORDS];
  uint32_t active[MRS_CFG_WORDS];
  uint32_t pending_vel[MRS_VEL_WORDS];
  uint32_t armed_vel[MRS_VEL_WORDS];
  uint32_t active_vel[MRS_VEL_WORDS];
  uint32_t pending_tone[MRS_TONE_WORDS];
  uint32_t armed_tone[MRS_TONE_WORDS];
  uint32_t active_tone[MRS_TONE_WORDS];
  bool armed = false;
  bool selftest_pending = false;
  uint32_t stt_status = 0;
  uint32_t stt_signature[3] = {0, 0, 0};
  bool keep_writes = false;
  bool configured = false;
  bool angle_hold = false;
  uint32_t irq_status = 0, irq_enable = 0, err_status = 0;
  uint32_t coal_count = 0, coal_timeout = 0;
  uint32_t ring_base_lo = 0, ring_base_hi = 0, ring_size = 4, ring_tail = 0;
  uint32_t tbl_sel = 0, tbl_index = 0;
  uint32_t frame_next = 0;
  uint32_t cnt_frames = 0, cnt_aborts = 0, cnt_discard = 0, cnt_interference = 0,
           cnt_lines = 0, cnt_range_sat = 0, cnt_doppler_sat = 0, cnt_ring_errors = 0,
           cnt_snap_errors = 0, cnt_frames_done = 0, clip_flags = 0, cnt_format_errors = 0;

  // Tables: small sets and the large tables
  std::vector<uint32_t> small[2][kSmallTables];
  std::vector<uint32_t> large[MRS_TBL_COUNT - 5];

  // Stream state
  bool in_frame = false;
  uint32_t line_loop = 0, line_tx = 0, line_rx = 0, beat = 0;
  std::vector<uint32_t> line;
  std::vector<uint32_t> chirp;  // 16 receivers x 256 bins of the current chirp
  std::vector<uint32_t> held;   // BFP blocks of both slots of the current pair, 256 bins each
  std::vector<Frame> frames;
  std::deque<Beat> waiting;  // frame start held for its slot, and the beats behind it
  uint32_t stream_count = 0;
  ToneNoise noise{0};

  // Memory and ring
  Memory memory;
  std::vector<Range> ranges;
  uint64_t entry_count = 0;
  std::vector<std::array<uint32_t, MRS_ENTRY_WORDS>> entries;

  // Kept map of velocity disambiguation and its tag
  std::vector<uint16_t> kept = std::vector<uint16_t>(MRS_MAP_CELLS, 0);
  bool kept_valid = false;
  uint32_t kept_frame = 0, kept_rows = 0;

  mrs_model() {
    for (int set = 0; set < 2; set++)
      for (uint32_t id = 0; id < 5; id++) small[set][id].assign(mrs_table_words(id), 0);
    for (int set = 0; set < 2; set++)
      small[set][small_index(MRS_TBL_TONE_WEIGHT)].assign(mrs_table_words(MRS_TBL_TONE_WEIGHT), 0);
    for (uint32_t id = 5; id < MRS_TBL_COUNT; id++) large[id - 5].assign(mrs_table_words(id), 0);
    reset();
  }

  void reset() {
    std::copy(kCfgReset, kCfgReset + MRS_CFG_WORDS, pending);
    std::copy(kCfgReset, kCfgReset + MRS_CFG_WORDS, active);
    std::copy(kVelReset, kVelReset + MRS_VEL_WORDS, pending_vel);
    std::copy(kVelReset, kVelReset + MRS_VEL_WORDS, active_vel);
    std::fill(pending_tone, pending_tone + MRS_TONE_WORDS, 0);
    std::fill(active_tone, active_tone + MRS_TONE_WORDS, 0);
    kept_valid = false;
    armed = configured = angle_hold = false;
    selftest_pending = false;
    stt_status = 0;
    std::fill(stt_signature, stt_signature + 3, 0);
    stream_count = 0;
    irq_status = irq_enable = err_status = 0;
    coal_count = coal_timeout = 0;
    ring_base_lo = ring_base_hi = 0;
    ring_size = 4;
    ring_tail = 0;
    tbl_sel = tbl_index = 0;
    frame_next = 0;
    cnt_frames = cnt_aborts = cnt_discard = cnt_interference = cnt_lines = 0;
    cnt_range_sat = cnt_doppler_sat = cnt_ring_errors = cnt_snap_errors = 0;
    cnt_frames_done = clip_flags = cnt_format_errors = 0;
    in_frame = false;
    waiting.clear();
    frames.clear();
    entries.clear();
    entry_count = 0;
  }

  // Memory access with injected errors and protected regions
  bool overlaps(uint64_t addr, uint64_t bytes, uint32_t kind) const {
    for (const Range &range : ranges)
      if ((range.kind & kind) && addr < range.hi && addr + bytes > range.lo) return true;
    return false;
  }
  bool write_burst(uint64_t addr, const uint8_t *data, uint64_t bytes) {
    if (overlaps(addr, bytes, 2)) return false;
    if (!overlaps(addr, bytes, 4)) memory.write(addr, data, bytes);
    return true;
  }
  bool read_burst(uint64_t addr, uint8_t *data, uint64_t bytes, bool *format_error = nullptr) {
    memory.read(addr, data, bytes);
    bool failed = false;
    for (uint64_t offset = 0; offset < bytes; offset += 32) {
      if (overlaps(addr + offset, 32, 8)) data[offset] |= 0xF;
      if (overlaps(addr + offset, 32, 1))
        failed = true;
      else if (format_error && (data[offset] & 0xF) > 9)
        *format_error = true;
    }
    return !failed;
  }

  void format_error(Frame &frame) {
    frame.format_error = true;
    cnt_format_errors++;
    set_error(MRS_ERR_FORMAT);
  }

  void set_error(uint32_t bit) {
    if (!((err_status >> bit) & 1)) irq_status |= 1u << MRS_IRQ_ERROR;
    err_status |= 1u << bit;
  }

  bool set_in_use(uint32_t set) const {
    for (const Frame &frame : frames)
      if (!frame.done && (frame.cfg[MRS_CFG_TABLE_SET] & 1) == set) return true;
    return false;
  }
  bool slot_held(uint32_t slot) const {
    for (const Frame &frame : frames)
      if (!frame.done && frame.slot == slot) return true;
    return false;
  }
  bool angle_busy() const {
    for (const Frame &frame : frames)
      if (!frame.done) return true;
    return false;
  }

  static uint64_t base(const uint32_t *cfg, int lo) {
    return (uint64_t(cfg[lo + 1] & 0xFF) << 32) | (cfg[lo] & 0xFFFFF000u);
  }
  uint64_t ring_base() const { return (uint64_t(ring_base_hi & 0xFF) << 32) | (ring_base_lo & ~31u); }

  static bool geometry_ok(const uint32_t *cfg) {
    const uint32_t n_tx = cfg[MRS_CFG_N_TX], n_loop = cfg[MRS_CFG_N_LOOP];
    const uint32_t n_samp = cfg[MRS_CFG_N_SAMP], n_range = cfg[MRS_CFG_N_RANGE];
    const bool tdm_ok = n_tx >= 1 && n_tx <= 12 && n_loop >= 1 && n_loop <= 128 && n_samp >= 2 &&
                        n_samp <= 256 && !(n_samp & 1) && n_range >= 2 && n_range <= 256 &&
                        !(n_range & 1);
    const uint32_t el_length = (cfg[MRS_CFG_DMLE_CTRL] >> 8) & 0xF;
    if ((cfg[MRS_CFG_DMLE_CTRL] & 1) && (el_length < 3 || el_length > MRS_N_EL)) return false;
    if (!(cfg[MRS_CFG_MIMO_MODE] & 1)) return tdm_ok;
    const uint32_t n_ddm = cfg[MRS_CFG_N_DDM];
    return tdm_ok && n_tx >= 2 && n_ddm >= 1 && n_ddm < n_tx;
  }

  static bool tone_ok(const uint32_t *cfg, const uint32_t *tone) {
    const uint32_t check_cell = tone[MRS_TONE_CHECK_CELL];
    const bool enable = (check_cell >> MRS_CHECK_CELL_ENABLE) & 1;
    if (enable && field(check_cell, 7, 0) >= cfg[MRS_CFG_N_RANGE]) return false;
    if (field(check_cell, 20, 16) == 0x10) return false;
    return field(tone[MRS_TONE_CTRL], 12, 8) <= 16;
  }

  static bool vel_ok(const uint32_t *cfg, const uint32_t *vel) {
    if (!(vel[MRS_VEL_CTRL] & 1)) return true;
    const auto rho_ok = [](uint32_t rho) { return rho >= 0x2000 && rho <= 0x7FFF; };
    return !(cfg[MRS_CFG_MIMO_MODE] & 1) && ((vel[MRS_VEL_CTRL] >> 8) & 0xF) != 0 &&
           rho_ok(vel[MRS_VEL_RHO_EVEN]) && rho_ok(vel[MRS_VEL_RHO_ODD]);
  }

  const std::vector<uint32_t> &table(const Frame &frame, uint32_t id) const {
    return small[frame.cfg[MRS_CFG_TABLE_SET] & 1][small_index(id)];
  }

  Frame *find(uint32_t number) {
    for (auto it = frames.rbegin(); it != frames.rend(); ++it)
      if (it->number == (number & 0xFFFF)) return &*it;
    return nullptr;
  }
  const Frame *find(uint32_t number) const {
    return const_cast<mrs_model *>(this)->find(number);
  }

  int apb_write(uint32_t addr, uint32_t data, uint32_t strb);
  int apb_read(uint32_t addr, uint32_t &data);
  void stream_beat(uint64_t data, uint32_t user, bool last);
  bool judge(const Beat &input);
  void take_beat(uint64_t data);
  void release();
  bool serve_selftest();
  void admit(bool generated);
  void report(Frame &frame);
  void abort_frame();
  void line_done();
  void write_range_units(Frame &frame);
  void write_range_blocks(Frame &frame);
  void doppler_samples(Frame &frame, std::vector<uint32_t> &cube);
  void doppler_blocks(Frame &frame, std::vector<uint32_t> &cube);
  void doppler_column(Frame &frame, uint32_t slot, const uint32_t *in, uint32_t *out);
  bool read_snapshot(Frame &frame, uint32_t range, uint32_t doppler, uint32_t *snapshot,
                     bool &format_bad);
  bool disambiguate(const Frame &frame, const std::vector<uint16_t> &map, const uint64_t *list,
                    uint32_t length, std::vector<uint32_t> &results);
  void process(Frame &frame);
  void write_entry(const uint32_t *words, bool &failed);
};

// Registers

int mrs_model::apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  addr &= 0xFFFC;
  uint32_t byte_mask = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) byte_mask |= 0xFFu << (8 * b);
  auto merge = [&](uint32_t old_value) { return (old_value & ~byte_mask) | (data & byte_mask); };

  if (addr >= MRS_REG_CFG_BASE && addr < MRS_REG_CFG_BASE + 4 * MRS_CFG_WORDS) {
    if (armed) return 1;
    const uint32_t word = (addr - MRS_REG_CFG_BASE) / 4;
    pending[word] = merge(pending[word]) & kCfgMask[word];
    return 0;
  }
  if (addr >= MRS_REG_VEL_BASE && addr < MRS_REG_VEL_BASE + 4 * MRS_VEL_WORDS) {
    if (armed) return 1;
    const uint32_t word = (addr - MRS_REG_VEL_BASE) / 4;
    pending_vel[word] = merge(pending_vel[word]) & kVelMask[word];
    return 0;
  }
  if (addr >= MRS_REG_TONE_BASE && addr < MRS_REG_TONE_BASE + 4 * MRS_TONE_WORDS) {
    if (armed) return 1;
    const uint32_t word = (addr - MRS_REG_TONE_BASE) / 4;
    pending_tone[word] = merge(pending_tone[word]) & kToneMask[word];
    return 0;
  }
  switch (addr) {
    case MRS_REG_CTRL: {
      const uint32_t value = merge(angle_hold ? 2u : 0u);
      if ((byte_mask & 1) && (value & 1)) {
        if (!armed) {
          if (!geometry_ok(pending) || !vel_ok(pending, pending_vel) ||
              !tone_ok(pending, pending_tone))
            return 1;
          std::copy(pending, pending + MRS_CFG_WORDS, armed_cfg);
          std::copy(pending_vel, pending_vel + MRS_VEL_WORDS, armed_vel);
          std::copy(pending_tone, pending_tone + MRS_TONE_WORDS, armed_tone);
          armed = true;
          configured = true;
        }
      }
      angle_hold = (value >> 1) & 1;
      if ((byte_mask & 1) && ((value >> MRS_CTRL_SELFTEST) & 1)) selftest_pending = true;
      if (selftest_pending) release();
      return 0;
    }
    case MRS_REG_IRQ_STATUS:
      irq_status &= ~(merge(0) & kIrqMask);
      return 0;
    case MRS_REG_IRQ_ENABLE:
      irq_enable = merge(irq_enable) & kIrqMask;
      return 0;
    case MRS_REG_ERR_STATUS:
      err_status &= ~(merge(0) & 0x3FF);
      return 0;
    case MRS_REG_COAL_COUNT:
      coal_count = merge(coal_count) & 0xFFFF;
      return 0;
    case MRS_REG_COAL_TIMEOUT:
      coal_timeout = merge(coal_timeout) & 0xFFFFFF;
      return 0;
    case MRS_REG_RING_BASE_LO:
      if (configured) return 1;
      ring_base_lo = merge(ring_base_lo) & 0xFFFFFFE0u;
      return 0;
    case MRS_REG_RING_BASE_HI:
      if (configured) return 1;
      ring_base_hi = merge(ring_base_hi) & 0xFF;
      return 0;
    case MRS_REG_RING_SIZE: {
      if (configured) return 1;
      const uint32_t value = merge(ring_size) & 0x1F;
      if (value < 4 || value > 16) return 1;
      ring_size = value;
      return 0;
    }
    case MRS_REG_RING_TAIL:
      ring_tail = merge(ring_tail);
      return 0;
    case MRS_REG_TBL_SEL:
      tbl_sel = merge(tbl_sel) & 0x10F;
      return 0;
    case MRS_REG_TBL_INDEX:
      tbl_index = merge(tbl_index) & 0xFFFF;
      return 0;
    case MRS_REG_TBL_DATA: {
      const uint32_t id = tbl_sel & 0xF;
      const uint32_t set = (tbl_sel >> 8) & 1;
      if (mrs_table_words(id) == 0) return 1;
      if (tbl_index >= mrs_table_words(id)) return 1;
      if (small_index(id) >= 0) {
        if (set_in_use(set)) return 1;
        small[set][small_index(id)][tbl_index] = data & byte_mask;
      } else {
        if (!angle_hold || angle_busy()) return 1;
        large[id - 5][tbl_index] = data & byte_mask;
      }
      tbl_index = (tbl_index + 1) & 0xFFFF;
      return 0;
    }
    case MRS_REG_CLIP_FLAGS:
      clip_flags &= ~merge(0);
      return 0;
    default:
      return 1;
  }
}

int mrs_model::apb_read(uint32_t addr, uint32_t &data) {
  addr &= 0xFFFC;
  data = 0;
  if (addr >= MRS_REG_CFG_BASE && addr < MRS_REG_CFG_BASE + 4 * MRS_CFG_WORDS) {
    data = pending[(addr - MRS_REG_CFG_BASE) / 4];
    return 0;
  }
  if (addr >= MRS_REG_VEL_BASE && addr < MRS_REG_VEL_BASE + 4 * MRS_VEL_WORDS) {
    data = pending_vel[(addr - MRS_REG_VEL_BASE) / 4];
    return 0;
  }
  if (addr >= MRS_REG_TONE_BASE && addr < MRS_REG_TONE_BASE + 4 * MRS_TONE_WORDS) {
    data = pending_tone[(addr - MRS_REG_TONE_BASE) / 4];
    return 0;
  }
  switch (addr) {
    case MRS_REG_ID: data = kId; return 0;
    case MRS_REG_CTRL:
      data = (angle_hold ? 1u << MRS_CTRL_ANGLE_HOLD : 0u) |
             (selftest_pending ? 1u << MRS_CTRL_SELFTEST : 0u);
      return 0;
    case MRS_REG_STATUS:
      data = (configured ? 1u : 0u) | (armed ? 2u : 0u) | (set_in_use(0) ? 0x80u : 0u) |
             (set_in_use(1) ? 0x100u : 0u);
      return 0;
    case MRS_REG_IRQ_STATUS: data = irq_status; return 0;
    case MRS_REG_IRQ_ENABLE: data = irq_enable; return 0;
    case MRS_REG_ERR_STATUS: data = err_status; return 0;
    case MRS_REG_FRAME_NEXT: data = frame_next & 0xFFFF; return 0;
    case MRS_REG_COAL_COUNT: data = coal_count; return 0;
    case MRS_REG_COAL_TIMEOUT: data = coal_timeout; return 0;
    case MRS_REG_RING_BASE_LO: data = ring_base_lo; return 0;
    case MRS_REG_RING_BASE_HI: data = ring_base_hi; return 0;
    case MRS_REG_RING_SIZE: data = ring_size; return 0;
    case MRS_REG_RING_HEAD: data = static_cast<uint32_t>(entry_count); return 0;
    case MRS_REG_RING_TAIL: data = ring_tail; return 0;
    case MRS_REG_TBL_SEL: data = tbl_sel; return 0;
    case MRS_REG_TBL_INDEX: data = tbl_index; return 0;
    case MRS_REG_TBL_DATA: return 0;
    case MRS_REG_CNT_FRAMES: data = cnt_frames; return 0;
    case MRS_REG_CNT_ABORTS: data = cnt_aborts; return 0;
    case MRS_REG_CNT_STALL: return 0;
    case MRS_REG_CNT_DISCARD: data = cnt_discard; return 0;
    case MRS_REG_CNT_INTERFERENCE: data = cnt_interference; return 0;
    case MRS_REG_CNT_LINES: data = cnt_lines; return 0;
    case MRS_REG_CNT_RANGE_SAT: data = cnt_range_sat; return 0;
    case MRS_REG_CNT_DOPPLER_SAT: data = cnt_doppler_sat; return 0;
    case MRS_REG_CNT_RING_ERRORS: data = cnt_ring_errors; return 0;
    case MRS_REG_CNT_SNAP_ERRORS: data = cnt_snap_errors; return 0;
    case MRS_REG_CNT_FRAMES_DONE: data = cnt_frames_done; return 0;
    case MRS_REG_CLIP_FLAGS: data = clip_flags; return 0;
    case MRS_REG_CNT_FORMAT_ERRORS: data = cnt_format_errors; return 0;
    case MRS_REG_STT_STATUS: data = stt_status; return 0;
    case MRS_REG_STT_SIG_RC: data = stt_signature[MRS_SIG_RC]; return 0;
    case MRS_REG_STT_SIG_DC: data = stt_signature[MRS_SIG_DC]; return 0;
    case MRS_REG_STT_SIG_REC: data = stt_signature[MRS_SIG_REC]; return 0;
    default: return 1;
  }
}

// Stream and acquisition

void mrs_model::admit(bool generated) {
  if (armed) {
    std::copy(armed_cfg, armed_cfg + MRS_CFG_WORDS, active);
    std::copy(armed_vel, armed_vel + MRS_VEL_WORDS, active_vel);
    std::copy(armed_tone, armed_tone + MRS_TONE_WORDS, active_tone);
    armed = false;
  }
  Frame frame;
  frame.number = frame_next;
  frame.slot = frame_next & 1;
  std::copy(active, active + MRS_CFG_WORDS, frame.cfg);
  std::copy(active_vel, active_vel + MRS_VEL_WORDS, frame.vel);
  std::copy(active_tone, active_tone + MRS_TONE_WORDS, frame.tone);
  frame.generated = generated;
  frame.stream_count = stream_count;
  frame.keep = keep_writes;
  if (!generated) stream_count = (stream_count + 1) & 0xFFFF;
  noise.state = frame.tone[MRS_TONE_SEED];
  frames.push_back(std::move(frame));
  frame_next = (frame_next + 1) & 0xFFFF;
  cnt_frames++;
  in_frame = true;
  line_loop = line_tx = line_rx = beat = 0;
  line.clear();
  chirp.assign(16 * 256, 0);
  held.assign(2 * 256 * MRS_BFP_BLOCK_WORDS, 0);
}

void mrs_model::abort_frame() {
  Frame &frame = frames.back();
  frame.aborted = true;
  in_frame = false;
  cnt_aborts++;
  set_error(MRS_ERR_LINE);
  irq_status |= 1u << MRS_IRQ_ABORT;
  process(frame);
}

void mrs_model::stream_beat(uint64_t data, uint32_t user, bool last) {
  waiting.push_back({data, user, last});
  release();
}

// Serve a self-test request, then judge the waiting beats in order until a frame
// start finds its slot held or a request ahead of it
void mrs_model::release() {
  for (;;) {
    if (serve_selftest()) continue;
    if (waiting.empty() || !judge(waiting.front())) return;
    waiting.pop_front();
  }
}

// Make a generated frame of zero samples once the request may take the next slot
bool mrs_model::serve_selftest() {
  if (!selftest_pending || !configured || in_frame || slot_held(frame_next & 1)) return false;
  selftest_pending = false;
  admit(true);
  const uint32_t *cfg = frames.back().cfg;
  const uint32_t beats = (cfg[MRS_CFG_N_SAMP] & 0x1FF) / 2;
  const uint32_t lines = 16 * (cfg[MRS_CFG_N_TX] & 0xF) * (cfg[MRS_CFG_N_LOOP] & 0xFF);
  for (uint32_t k = 0; k < lines * beats; k++) take_beat(0);
  return true;
}

// Returns false for a frame start that must wait for frame n - 2 to be done, or for
// a pending self-test request
bool mrs_model::judge(const Beat &input) {
  const uint64_t data = input.data;
  const uint32_t user = input.user;
  const bool last = input.last;
  const bool frame_start = (user >> 15) & 1;
  if (!configured) {
    cnt_discard++;
    return true;
  }
  if (in_frame && frame_start) abort_frame();
  if (!in_frame) {
    if (!frame_start) {
      cnt_discard++;
      return true;
    }
    if (selftest_pending || slot_held(frame_next & 1)) return false;
    admit(false);
  }

  // Check the line markers and length
  const Frame &frame = frames.back();
  const uint32_t beats = (frame.cfg[MRS_CFG_N_SAMP] & 0x1FF) / 2;
  const uint32_t rx = user & 0xF, tx = (user >> 4) & 0xF, loop = (user >> 8) & 0x7F;
  const bool marker_ok = rx == line_rx && tx == line_tx && loop == line_loop;
  const bool short_line = last && beat + 1 < beats;
  const bool long_line = !last && beat + 1 == beats;
  if (!marker_ok || short_line || long_line) {
    cnt_discard++;
    abort_frame();
    return true;
  }
  take_beat(data);
  return true;
}

// Add tone and noise to a beat that passed the line checks, and hold it in the line
void mrs_model::take_beat(uint64_t data) {
  const Frame &frame = frames.back();
  const uint32_t *cfg = frame.cfg;
  uint32_t words[2] = {static_cast<uint32_t>(data), static_cast<uint32_t>(data >> 32)};
  if (frame.tone_on()) {
    const uint32_t *tone = frame.tone;
    int32_t noise_values[4];
    noise.beat(std::min<uint32_t>(field(tone[MRS_TONE_CTRL], 12, 8), 16), noise_values);
    const uint32_t weight = table(frame, MRS_TBL_TONE_WEIGHT)[16 * line_tx + line_rx];
    const uint64_t chirp_index = uint64_t(line_loop) * (cfg[MRS_CFG_N_TX] & 0xF) + line_tx;
    for (uint32_t k = 0; k < 2; k++) {
      const uint64_t n = 2 * beat + k;
      const uint32_t theta = static_cast<uint32_t>(
          (uint64_t(tone[MRS_TONE_ALPHA]) * n + uint64_t(tone[MRS_TONE_BETA]) * chirp_index) &
          0xFFFFFF);
      int32_t tone_i, tone_q;
      tone_sample(theta, sample_i(weight), sample_q(weight), tone_i, tone_q);
      const int64_t y_i = saturate(sample_i(words[k]) + tone_i + noise_values[2 * k], 16);
      const int64_t y_q = saturate(sample_q(words[k]) + tone_q + noise_values[2 * k + 1], 16);
      words[k] = sample_pack(static_cast<int32_t>(y_i), static_cast<int32_t>(y_q));
    }
  }

  line.push_back(words[0]);
  line.push_back(words[1]);
  beat++;
  if (beat == (cfg[MRS_CFG_N_SAMP] & 0x1FF) / 2) line_done();
}

void mrs_model::line_done() {
  Frame &frame = frames.back();
  const uint32_t *cfg = frame.cfg;

  // Condition and transform the line
  int32_t conditioned[2 * MRS_N_SAMP_MAX];
  uint32_t info[2] = {0, 0};
  mrs_ingest_line(cfg, line.data(), conditioned, info);
  if (info[0]) clip_flags |= 1u << line_rx;
  cnt_interference += info[1];
  const uint32_t events =
      mrs_range_fft(cfg, table(frame, MRS_TBL_RANGE_WINDOW).data(), conditioned,
                    chirp.data() + 256 * line_rx);
  if (events) {
    frame.range_sat = sat16(frame.range_sat + events);
    cnt_range_sat += events;
    set_error(MRS_ERR_RANGE_SAT);
  }
  cnt_lines++;
  line.clear();
  beat = 0;

  // Write the chirp's range-cube units after its last receiver
  if (line_rx == 15) {
    if (frame.bfp())
      write_range_blocks(frame);
    else
      write_range_units(frame);
  }

  // Advance to the next line
  if (++line_rx == 16) {
    line_rx = 0;
    if (++line_tx == (cfg[MRS_CFG_N_TX] & 0xF)) {
      line_tx = 0;
      if (++line_loop == (cfg[MRS_CFG_N_LOOP] & 0xFF)) {
        in_frame = false;
        process(frame);
      }
    }
  }
}

void mrs_model::write_range_units(Frame &frame) {
  const uint64_t rc_base = base(frame.cfg, frame.slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
  const uint32_t n_range = frame.cfg[MRS_CFG_N_RANGE] & 0x1FF;
  for (uint32_t b = 0; b < n_range / 2; b++) {
    uint32_t unit[32];
    for (uint32_t x = 0; x < 16; x++)
      for (uint32_t r = 0; r < 2; r++) unit[x * 2 + r] = chirp[256 * x + 2 * b + r];
    const uint64_t addr = rc_base + ((uint64_t(b) * 12 + line_tx) * 128 + line_loop) * 128;
    frame.cover(MRS_SIG_RC, unit, sizeof(unit));
    if (!write_burst(addr, reinterpret_cast<const uint8_t *>(unit), 128)) {
      frame.cube_write_error = true;
      set_error(MRS_ERR_CUBE_WRITE);
    }
  }
}

void mrs_model::write_range_blocks(Frame &frame) {
  const uint64_t rc_base = base(frame.cfg, frame.slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
  const uint32_t n_range = frame.cfg[MRS_CFG_N_RANGE] & 0x1FF;
  const uint32_t n_tx = frame.cfg[MRS_CFG_N_TX] & 0xF;
  const uint32_t words = MRS_BFP_BLOCK_WORDS;

  // Encode the 16 receivers of every kept bin
  uint32_t *blocks = held.data() + (line_tx & 1) * 256 * words;
  for (uint32_t k = 0; k < n_range; k++) {
    int16_t i[MRS_N_RX], q[MRS_N_RX];
    for (uint32_t x = 0; x < MRS_N_RX; x++) {
      i[x] = static_cast<int16_t>(sample_i(chirp[256 * x + k]));
      q[x] = static_cast<int16_t>(sample_q(chirp[256 * x + k]));
    }
    mrs_bfp_encode(i, q, blocks + k * words);
  }

  // Write the pair once its second slot has passed, or its only slot when N_tx is odd
  if (!(line_tx & 1)) {
    if (line_tx + 1 < n_tx) return;
    std::fill(held.begin() + 256 * words, held.end(), 0);
  }
  const uint32_t pair = line_tx >> 1;
  for (uint32_t b = 0; b < n_range / 2; b++) {
    uint32_t unit[4 * MRS_BFP_BLOCK_WORDS];
    for (uint32_t j = 0; j < 4; j++) {
      const uint32_t *block = held.data() + ((j >> 1) * 256 + 2 * b + (j & 1)) * words;
      std::copy(block, block + words, unit + j * words);
    }
    const uint64_t addr = rc_base + ((uint64_t(b) * 6 + pair) * 128 + line_loop) * 128;
    frame.cover(MRS_SIG_RC, unit, sizeof(unit));
    if (!write_burst(addr, reinterpret_cast<const uint8_t *>(unit), sizeof(unit))) {
      frame.cube_write_error = true;
      set_error(MRS_ERR_CUBE_WRITE);
    }
  }
}

// Ring

void mrs_model::write_entry(const uint32_t *words, bool &failed) {
  std::array<uint32_t, MRS_ENTRY_WORDS> entry;
  std::copy(words, words + MRS_ENTRY_WORDS, entry.begin());
  entries.push_back(entry);
  const uint64_t addr = ring_base() + (entry_count & ((1ull << ring_size) - 1)) * 32;
  entry_count++;
  failed = !write_burst(addr, reinterpret_cast<const uint8_t *>(words), 32);
  if (failed) {
    cnt_ring_errors++;
    set_error(MRS_ERR_RING_WRITE);
  }
}

// Later stages of one frame

void mrs_model::doppler_column(Frame &frame, uint32_t slot, const uint32_t *in, uint32_t *out) {
  const uint32_t events = mrs_doppler_fft(frame.cfg, table(frame, MRS_TBL_DOPPLER_WINDOW).data(),
                                          table(frame, MRS_TBL_PHASE_STEP)[slot], in, out);
  if (events) {
    frame.doppler_sat = sat16(frame.doppler_sat + events);
    cnt_doppler_sat += events;
    set_error(MRS_ERR_DOPPLER_SAT);
  }
}

void mrs_model::doppler_samples(Frame &frame, std::vector<uint32_t> &cube) {
  const uint32_t *cfg = frame.cfg;
  const uint32_t n_tx = cfg[MRS_CFG_N_TX] & 0xF;
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE] & 0x1FF;
  const uint32_t n_loop = cfg[MRS_CFG_N_LOOP] & 0xFF;
  const uint64_t rc_base = base(cfg, frame.slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
  std::vector<uint8_t> tile(16384);
  for (uint32_t b = 0; b < n_range / 2; b++) {
    for (uint32_t t = 0; t < n_tx; t++) {
      const uint64_t tile_addr = rc_base + (uint64_t(b) * 12 + t) * 128 * 128;
      if (!read_burst(tile_addr, tile.data(), tile.size())) {
        std::fill(tile.begin(), tile.end(), 0);
        frame.tile_read_error = true;
        set_error(MRS_ERR_TILE_READ);
      }
      const uint32_t *samples = reinterpret_cast<const uint32_t *>(tile.data());
      for (uint32_t r = 2 * b; r < 2 * b + 2; r++) {
        for (uint32_t x = 0; x < 16; x++) {
          uint32_t in[128], out[128];
          for (uint32_t l = 0; l < 128; l++) in[l] = l < n_loop ? samples[l * 32 + x * 2 + (r & 1)] : 0;
          doppler_column(frame, t, in, out);
          for (uint32_t d = 0; d < 128; d++) cube[(size_t(r) * 128 + d) * MRS_N_CH + 16 * t + x] = out[d];
        }
      }
    }
  }
}

void mrs_model::doppler_blocks(Frame &frame, std::vector<uint32_t> &cube) {
  const uint32_t *cfg = frame.cfg;
  const uint32_t n_tx = cfg[MRS_CFG_N_TX] & 0xF;
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE] & 0x1FF;
  const uint32_t n_loop = cfg[MRS_CFG_N_LOOP] & 0xFF;
  const uint64_t rc_base = base(cfg, frame.slot ? MRS_CFG_RC_BASE1_LO : MRS_CFG_RC_BASE0_LO);
  std::vector<uint32_t> tile(128 * 4 * MRS_BFP_BLOCK_WORDS);
  for (uint32_t b = 0; b < n_range / 2; b++) {
    for (uint32_t p = 0; p < (n_tx + 1) / 2; p++) {
      // Read the tile's loops below N_l, and zero both slots on an error or a bad block
      const uint64_t tile_addr = rc_base + (uint64_t(b) * 6 + p) * 128 * 128;
      bool format_bad = false;
      const bool ok = read_burst(tile_addr, reinterpret_cast<uint8_t *>(tile.data()), 128 * n_loop,
                                 &format_bad);
      if (format_bad) format_error(frame);
      if (!ok || format_bad) {
        std::fill(tile.begin(), tile.end(), 0);
        frame.tile_read_error = true;
        set_error(MRS_ERR_TILE_READ);
      }

      // Decode beat j of loop l into slot 2p + (j >> 1) at bin 2b + (j & 1)
      std::vector<uint32_t> samples(4 * 16 * 128, 0);
      for (uint32_t l = 0; l < n_loop; l++) {
        for (uint32_t j = 0; j < 4; j++) {
          int16_t i[MRS_N_RX], q[MRS_N_RX];
          mrs_bfp_decode(tile.data() + (4 * l + j) * MRS_BFP_BLOCK_WORDS, i, q);
          for (uint32_t x = 0; x < MRS_N_RX; x++) samples[(j * 16 + x) * 128 + l] = sample_pack(i[x], q[x]);
        }
      }

      for (uint32_t j = 0; j < 4; j++) {
        const uint32_t t = 2 * p + (j >> 1), r = 2 * b + (j & 1);
        if (t >= n_tx) continue;
        for (uint32_t x = 0; x < 16; x++) {
          uint32_t out[128];
          doppler_column(frame, t, &samples[(j * 16 + x) * 128], out);
          for (uint32_t d = 0; d < 128; d++) cube[(size_t(r) * 128 + d) * MRS_N_CH + 16 * t + x] = out[d];
        }
      }
    }
  }
}

bool mrs_model::read_snapshot(Frame &frame, uint32_t range, uint32_t doppler, uint32_t *snapshot,
                              bool &format_bad) {
  const uint32_t *cfg = frame.cfg;
  const uint64_t dc_base = base(cfg, frame.slot ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
  format_bad = false;
  if (!frame.bfp())
    return read_burst(dc_base + (uint64_t(range) * 128 + doppler) * 768,
                      reinterpret_cast<uint8_t *>(snapshot), 768);

  // Read and decode the groups of slots below N_tx, leaving the rest zero
  const uint32_t blocks = 4 * (((cfg[MRS_CFG_N_TX] & 0xF) + 3) / 4);
  uint32_t raw[12 * MRS_BFP_BLOCK_WORDS];
  const bool ok = read_burst(dc_base + (uint64_t(range) * 128 + doppler) * 384,
                             reinterpret_cast<uint8_t *>(raw), 32 * blocks, &format_bad);
  std::fill(snapshot, snapshot + MRS_N_CH, 0);
  for (uint32_t t = 0; t < blocks; t++) {
    int16_t i[MRS_N_RX], q[MRS_N_RX];
    mrs_bfp_decode(raw + t * MRS_BFP_BLOCK_WORDS, i, q);
    for (uint32_t x = 0; x < MRS_N_RX; x++) snapshot[16 * t + x] = sample_pack(i[x], q[x]);
  }
  if (format_bad) format_error(frame);
  return ok && !format_bad;
}

// Test the list against the kept map, then keep the dilated map of a stream frame.
// Returns true when the kept map was not usable, as in every generated frame.
bool mrs_model::disambiguate(const Frame &frame, const std::vector<uint16_t> &map,
                             const uint64_t *list, uint32_t length,
                             std::vector<uint32_t> &results) {
  const uint32_t *vel = frame.vel;
  const uint32_t count = frame.stream_count;
  const bool odd = count & 1;
  const bool usable =
      !frame.generated && kept_valid && kept_frame == ((count - 1) & 0xFFFF);
  const uint32_t check_cell = frame.tone[MRS_TONE_CHECK_CELL];
  const uint32_t tone_result = (1u << 6) | field(check_cell, 20, 16);
  for (uint32_t seq = 0; seq < length; seq++) {
    const uint64_t det = list[seq];
    const int range = static_cast<int>(det >> 32) & 0xFF;
    const int doppler = static_cast<int>(det >> 25) & 0x7F;

    // Resolve the tone cell with its programmed wrap count, without the kept map
    if (frame.tone_on() && uint32_t(range) == field(check_cell, 7, 0) &&
        uint32_t(doppler) == field(check_cell, 14, 8)) {
      results[seq] = tone_result;
      continue;
    }
    if (frame.generated) {
      results[seq] = 0;
      continue;
    }
    results[seq] = mrs_vel_test(kept.data(), static_cast<int>(kept_rows), usable,
                                static_cast<int>((vel[MRS_VEL_CTRL] >> 8) & 0xF),
                                vel[odd ? MRS_VEL_RHO_ODD : MRS_VEL_RHO_EVEN],
                                vel[odd ? MRS_VEL_MU_ODD : MRS_VEL_MU_EVEN], vel[MRS_VEL_CAND],
                                vel[MRS_VEL_GAIN], vel[MRS_VEL_WEAK], range, doppler,
                                static_cast<uint32_t>(det) & 0xFFFF, map[range * 128 + doppler]);
  }
  if (frame.generated) return true;
  const uint32_t n_range = frame.cfg[MRS_CFG_N_RANGE] & 0x1FF;
  mrs_vel_dilate(map.data(), static_cast<int>(n_range), kept.data());
  kept_valid = true;
  kept_frame = count;
  kept_rows = n_range;
  return !usable;
}

void mrs_model::process(Frame &frame) {
  const uint32_t *cfg = frame.cfg;
  const uint32_t *tone = frame.tone;
  const uint32_t n_tx = cfg[MRS_CFG_N_TX] & 0xF;
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE] & 0x1FF;
  std::vector<uint64_t> list(MRS_DET_MAX);
  std::vector<uint32_t> vel_results(MRS_DET_MAX, 0);
  uint32_t length = 0, total = 0, drops = 0;
  bool vel_no_map = frame.vel_on();
  bool tone_dropped = false;
  const uint64_t dc_base = base(cfg, frame.slot ? MRS_CFG_DC_BASE1_LO : MRS_CFG_DC_BASE0_LO);
  const uint32_t check_cell = tone[MRS_TONE_CHECK_CELL];
  const uint32_t tone_cell = field(check_cell, 7, 0) * 128 + field(check_cell, 14, 8);

  if (!frame.aborted) {
    // Doppler over every range bin and channel
    std::vector<uint32_t> cube(size_t(n_range) * 128 * MRS_N_CH, 0);
    if (frame.bfp())
      doppler_blocks(frame, cube);
    else
      doppler_samples(frame, cube);

    // Write the Doppler cube pass by pass, a pass being a range block and a slot group
    const uint32_t units = frame.bfp() ? (n_tx + 3) / 4 : (n_tx + 1) / 2;
    for (uint32_t b = 0; b < n_range / 2; b++) {
      for (uint32_t g = 0; g < units; g++) {
        for (uint32_t r = 2 * b; r < 2 * b + 2; r++) {
          for (uint32_t d = 0; d < 128; d++) {
            const uint32_t *cell = &cube[(size_t(r) * 128 + d) * MRS_N_CH];
            const uint64_t cell_addr =
                dc_base + (uint64_t(r) * 128 + d) * (frame.bfp() ? 384 : 768);
            uint32_t unit[32] = {};
            if (!frame.bfp()) {
              std::copy(cell + 32 * g, cell + 32 * g + 32, unit);
            } else {
              for (uint32_t t = 4 * g; t < std::min(4 * g + 4, n_tx); t++) {
                int16_t i[MRS_N_RX], q[MRS_N_RX];
                for (uint32_t x = 0; x < MRS_N_RX; x++) {
                  i[x] = static_cast<int16_t>(sample_i(cell[16 * t + x]));
                  q[x] = static_cast<int16_t>(sample_q(cell[16 * t + x]));
                }
                mrs_bfp_encode(i, q, unit + (t - 4 * g) * MRS_BFP_BLOCK_WORDS);
              }
            }
            frame.cover(MRS_SIG_DC, unit, sizeof(unit));
            if (!write_burst(cell_addr + 128 * g, reinterpret_cast<const uint8_t *>(unit), 128)) {
              frame.cube_write_error = true;
              set_error(MRS_ERR_CUBE_WRITE);
            }
          }
        }
      }
    }

    // NCI map
    std::vector<uint16_t> map(MRS_MAP_CELLS, 0);
    for (uint32_t r = 0; r < n_range; r++)
      for (uint32_t d = 0; d < 128; d++)
        map[r * 128 + d] =
            static_cast<uint16_t>(mrs_nci_cell(&cube[(size_t(r) * 128 + d) * MRS_N_CH], 16 * n_tx));

    // Detection, noting whether the overflow selection dropped the tone cell
    bool tone_detected = false;
    length = cfar_scan(cfg, map.data(), list.data(), &total, &drops, static_cast<int>(tone_cell),
                       &tone_detected);
    if (drops) set_error(MRS_ERR_LIST_OVERFLOW);
    if (tone_detected && drops) {
      tone_dropped = true;
      for (uint32_t seq = 0; seq < length; seq++)
        if (((list[seq] >> 25) & 0x7FFF) == tone_cell) tone_dropped = false;
    }

    // Velocity disambiguation after the list is final
    if (frame.vel_on()) vel_no_map = disambiguate(frame, map, list.data(), length, vel_results);
  }
  if (!frame.generated && (frame.aborted || !frame.vel_on())) kept_valid = false;

  // Angle stage and records
  uint32_t failed_writes = 0, read_errors = 0, el_pairs = 0, vel_resolved = 0;
  bool capped_any = false, cell_passed = false;
  const uint8_t frame_flags = static_cast<uint8_t>(
      ((frame.range_sat || frame.doppler_sat) ? 1u << 4 : 0u) | (frame.tile_read_error ? 1u << 5 : 0u));
  for (uint32_t seq = 0; seq < length; seq++) {
    const uint64_t det = list[seq];
    const uint32_t range = static_cast<uint32_t>(det >> 32) & 0xFF;
    const uint32_t doppler = static_cast<uint32_t>(det >> 25) & 0x7F;
    const uint32_t noise_entry = static_cast<uint32_t>(det) & 0xFFFF;
    uint32_t snapshot[MRS_N_CH];
    bool format_bad = false;
    const bool read_error = !read_snapshot(frame, range, doppler, snapshot, format_bad);
    if (read_error) {
      std::fill(snapshot, snapshot + MRS_N_CH, 0);
      read_errors++;
      cnt_snap_errors++;
      set_error(MRS_ERR_SNAP_READ);
    }

    // Rotate a resolved TDM snapshot by its wrap count
    const uint32_t vel = vel_results[seq];
    const int vel_k = static_cast<int>(sign_extend(vel & 0x1F, 5));
    if (frame.vel_on() && !frame.ddm() && !read_error && ((vel >> 6) & 1) && vel_k != 0)
      vel_rotate_snapshot(vel_k, table(frame, MRS_TBL_PHASE_STEP).data(), snapshot);
    if ((vel >> 6) & 1) vel_resolved++;

    // Demultiplex a DDM snapshot that was read without error
    int32_t ddm[4] = {0, 0, 0, 0};
    if (frame.ddm()) {
      if (read_error) {
        ddm[3] = doppler < 64 ? int32_t(doppler) : int32_t(doppler) - 128;
      } else {
        uint32_t demuxed[MRS_N_CH];
        mrs_ddm_demux(n_tx, cfg[MRS_CFG_N_DDM] & 0xF, cfg[MRS_CFG_DDM_WEAK] & 0xFFFF, doppler,
                      snapshot, demuxed, ddm);
        std::copy(demuxed, demuxed + MRS_N_CH, snapshot);
      }
    }

    int32_t elem_i[MRS_N_ELEM], elem_q[MRS_N_ELEM];
    mrs_snap_calibrate(table(frame, MRS_TBL_CHANNEL_MAP).data(),
                       table(frame, MRS_TBL_CALIBRATION).data(), snapshot, elem_i, elem_q);
    if (read_error) {
      std::fill(elem_i, elem_i + MRS_N_ELEM, 0);
      std::fill(elem_q, elem_q + MRS_N_ELEM, 0);
    }
    const uint64_t bf = mrs_bf_ddm(cfg, elem_i, elem_q, noise_entry, ddm[1]);
    std::vector<int64_t> products(2 * MRS_N_STEER);
    int64_t scalars[4];
    const uint64_t dml1 = mrs_dml1_ddm(cfg, large[0].data(), elem_i, elem_q, noise_entry,
                                       read_error, frame.requests, products.data(), scalars,
                                       ddm[1]);
    const bool requested = (dml1 >> 1) & 1;
    const bool capped = dml1 & 1;
    capped_any |= capped;
    uint64_t dml2 = 0;
    if (requested) {
      frame.requests++;
      dml2 = mrs_dml2(cfg, large[1].data(), products.data(), scalars);
    }

    // Elevation DML on the same elements
    uint64_t dmle = 0;
    if (frame.dmle() && !read_error)
      dmle = mrs_dmle(cfg, large[MRS_TBL_EL_DIRECTION - 5].data(),
                      large[MRS_TBL_EL_PAIR - 5].data(), elem_i, elem_q, noise_entry, ddm[1], 0,
                      nullptr, nullptr);
    if (((dmle >> 21) & 3) == 2) el_pairs++;

    uint32_t words[MRS_ENTRY_WORDS];
    mrs_pcw_record_vel(frame.number, seq, det, bf, dml1, dml2, frame_flags, read_error, words,
                       format_bad, ddm, dmle, frame.vel_on(), vel);
    mrs_pcw_record_generated(words, frame.generated);
    cell_passed |= mrs_tone_cell_match(words, check_cell, tone[MRS_TONE_CHECK_ANGLE]) != 0;

    // Records signature with the frame and sequence numbers taken as zero
    uint32_t covered[MRS_ENTRY_WORDS];
    std::copy(words, words + MRS_ENTRY_WORDS, covered);
    covered[0] &= ~0x1FFFFFFFu;
    frame.cover(MRS_SIG_REC, covered, sizeof(covered));

    bool failed;
    write_entry(words, failed);
    if (failed) failed_writes++;
  }

  // Self-test outcomes of a frame with the tone on
  uint32_t outcomes[3] = {MRS_SIG_OFF, MRS_SIG_OFF, MRS_SIG_OFF};
  uint32_t cell_check = MRS_CELL_OFF;
  if (frame.tone_on()) {
    const uint32_t sig_ctrl = tone[MRS_TONE_SIG_CTRL];
    for (uint32_t n = 0; n < 3; n++) {
      if (!((sig_ctrl >> n) & 1)) continue;
      if (frame.aborted)
        outcomes[n] = MRS_SIG_ABORTED;
      else
        outcomes[n] = frame.signature[n] == tone[MRS_TONE_SIG_RC_EXPECT + n] ? MRS_SIG_PASSED
                                                                           : MRS_SIG_FAILED;
    }
    if ((check_cell >> MRS_CHECK_CELL_ENABLE) & 1) {
      if (frame.aborted)
        cell_check = MRS_CELL_ABORTED;
      else if (cell_passed)
        cell_check = MRS_CELL_PASSED;
      else if (tone_dropped)
        cell_check = MRS_CELL_DROPPED;
      else
        cell_check = MRS_CELL_FAILED;
    }
  }
  frame.failed = outcomes[0] == MRS_SIG_FAILED || outcomes[1] == MRS_SIG_FAILED ||
                 outcomes[2] == MRS_SIG_FAILED || cell_check == MRS_CELL_FAILED;
  frame.stt_status = (frame.number & 0xFFFF) | (outcomes[0] << MRS_STT_SIG) |
                     (outcomes[1] << (MRS_STT_SIG + 2)) | (outcomes[2] << (MRS_STT_SIG + 4)) |
                     (cell_check << MRS_STT_CELL) |
                     (frame.generated ? 1u << MRS_STT_GENERATED : 0u) |
                     (frame.failed ? 1u << MRS_STT_FAILED : 0u);

  // Summary
  uint32_t summary_flags = 0;
  if (frame.aborted) summary_flags |= 1;
  if (frame.tile_read_error) summary_flags |= 2;
  if (frame.cube_write_error) summary_flags |= 4;
  if (frame.range_sat) summary_flags |= 8;
  if (frame.doppler_sat) summary_flags |= 16;
  if (drops) summary_flags |= 32;
  if (capped_any) summary_flags |= 64;
  if (read_errors) summary_flags |= 128;
  uint32_t words[MRS_ENTRY_WORDS];
  mrs_pcw_summary_vel(frame.number, length, sat16(total), sat16(drops), sat16(failed_writes),
                      frame.requests, summary_flags, frame.range_sat, frame.doppler_sat,
                      sat16(read_errors), words, frame.format_error, frame.ddm(), frame.dmle(),
                      el_pairs, frame.vel_on(), vel_no_map, vel_resolved);
  mrs_pcw_summary_selftest(words, frame.tone_on(), frame.generated, outcomes, cell_check);
  bool failed;
  write_entry(words, failed);
  frame.summarized = true;
  cnt_frames_done++;
  irq_status |= 1u << MRS_IRQ_FRAME_DONE;
}

// Self-test registers and interrupt of a frame with the tone on, at its summary's response
void mrs_model::report(Frame &frame) {
  if (frame.reported || !frame.summarized) return;
  frame.reported = true;
  if (!frame.tone_on()) return;
  stt_status = frame.stt_status;
  std::copy(frame.signature, frame.signature + 3, stt_signature);
  if (frame.failed) irq_status |= 1u << MRS_IRQ_SELFTEST;
}

// C interface

extern "C" {

mrs_model *mrs_model_new(void) { return new mrs_model(); }
void mrs_model_free(mrs_model *model) { delete model; }
void mrs_model_reset(mrs_model *model) { model->reset(); }

int mrs_model_apb_write(mrs_model *model, uint32_t addr, uint32_t data, uint32_t strb) {
  return model->apb_write(addr, data, strb);
}

int mrs_model_apb_read(mrs_model *model, uint32_t addr, uint32_t *data) {
  return model->apb_read(addr, *data);
}

void mrs_model_stream_beat(mrs_model *model, uint64_t data, uint32_t user, uint32_t last) {
  model->stream_beat(data, user, last != 0);
}

void mrs_model_frame_done(mrs_model *model, uint32_t frame) {
  for (Frame &entry : model->frames)
    if (entry.number == frame) entry.done = true;
  if (Frame *entry = model->find(frame)) model->report(*entry);
  model->release();
}

void mrs_model_error_range(mrs_model *model, uint64_t lo, uint64_t hi, uint32_t kind) {
  model->ranges.push_back({lo, hi, kind & 3});
}

void mrs_model_clear_error_ranges(mrs_model *model) {
  auto &ranges = model->ranges;
  ranges.erase(std::remove_if(ranges.begin(), ranges.end(),
                              [](const Range &range) { return range.kind != 4; }),
               ranges.end());
}

void mrs_model_protect_range(mrs_model *model, uint64_t lo, uint64_t hi) {
  model->ranges.push_back({lo, hi, 4});
}

void mrs_model_corrupt_range(mrs_model *model, uint64_t lo, uint64_t hi) {
  model->ranges.push_back({lo, hi, 8});
}

void mrs_model_mem_write(mrs_model *model, uint64_t addr, const uint8_t *data, uint64_t bytes) {
  model->memory.write(addr, data, bytes);
}

void mrs_model_mem_read(mrs_model *model, uint64_t addr, uint8_t *data, uint64_t bytes) {
  model->memory.read(addr, data, bytes);
}

uint32_t mrs_model_entry_count(const mrs_model *model) {
  return static_cast<uint32_t>(model->entries.size());
}

int mrs_model_entry(const mrs_model *model, uint32_t index, uint32_t *words) {
  if (index >= model->entries.size()) return 0;
  std::copy(model->entries[index].begin(), model->entries[index].end(), words);
  return 1;
}

uint32_t mrs_model_frame_count(const mrs_model *model) {
  return static_cast<uint32_t>(model->frames.size());
}

uint32_t mrs_model_frame_requests(const mrs_model *model, uint32_t frame) {
  for (const Frame &entry : model->frames)
    if (entry.number == frame) return entry.requests;
  return 0;
}

int mrs_model_frame_config(const mrs_model *model, uint32_t frame, uint32_t *cfg) {
  for (const Frame &entry : model->frames) {
    if (entry.number == frame) {
      std::copy(entry.cfg, entry.cfg + MRS_CFG_WORDS, cfg);
      return 1;
    }
  }
  return 0;
}

int mrs_model_frame_vel_config(const mrs_model *model, uint32_t frame, uint32_t *vel) {
  for (const Frame &entry : model->frames) {
    if (entry.number == frame) {
      std::copy(entry.vel, entry.vel + MRS_VEL_WORDS, vel);
      return 1;
    }
  }
  return 0;
}

int mrs_model_vel_tag(const mrs_model *model, uint32_t *frame, uint32_t *rows) {
  *frame = model->kept_frame;
  *rows = model->kept_rows;
  return model->kept_valid ? 1 : 0;
}

int mrs_model_frame_info(const mrs_model *model, uint32_t frame, uint32_t *info) {
  const Frame *entry = model->find(frame);
  if (!entry) return 0;
  info[0] = entry->generated ? 1 : 0;
  info[1] = entry->stream_count;
  info[2] = entry->tone_on() ? 1 : 0;
  info[3] = entry->summarized ? entry->stt_status : 0;
  return 1;
}

int mrs_model_frame_tone_config(const mrs_model *model, uint32_t frame, uint32_t *tone) {
  const Frame *entry = model->find(frame);
  if (!entry) return 0;
  std::copy(entry->tone, entry->tone + MRS_TONE_WORDS, tone);
  return 1;
}

int mrs_model_frame_signatures(const mrs_model *model, uint32_t frame, uint32_t *sig) {
  const Frame *entry = model->find(frame);
  if (!entry || !entry->summarized) return 0;
  std::copy(entry->signature, entry->signature + 3, sig);
  return 1;
}

void mrs_model_keep_writes(mrs_model *model, int on) { model->keep_writes = on != 0; }

uint64_t mrs_model_frame_writes(const mrs_model *model, uint32_t frame, uint32_t kind,
                                uint8_t *data, uint64_t bytes) {
  const Frame *entry = model->find(frame);
  if (!entry || kind > MRS_SIG_REC) return 0;
  const std::vector<uint8_t> &kept = entry->writes[kind];
  if (data) std::copy(kept.begin(), kept.begin() + std::min<uint64_t>(bytes, kept.size()), data);
  return kept.size();
}

int mrs_model_selftest_pending(const mrs_model *model) { return model->selftest_pending ? 1 : 0; }

int mrs_model_armed(const mrs_model *model) { return model->armed ? 1 : 0; }

uint32_t mrs_model_register(const mrs_model *model, uint32_t addr) {
  uint32_t data = 0;
  const_cast<mrs_model *>(model)->apb_read(addr, data);
  return data;
}

}  // extern "C"
