// Motueka-RSP top-level testbench

#ifndef MRS_TB_H
#define MRS_TB_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "mrs_model.h"

class Vmrs_top;
class VerilatedContext;

namespace mrs_tb {

struct Beat {
  uint64_t data;
  uint16_t user;
  uint8_t last;
};

// Target of an interleaved sequence in one frame: range bin and unwrapped Doppler
// index of that frame, steering index and amplitude
struct VelocityTarget {
  uint32_t frame;
  double range, doppler, az, amp;
};

// Scene files written by the scene generator
struct Scene {
  std::vector<std::vector<std::pair<uint32_t, uint32_t>>> configs;
  std::vector<std::map<uint32_t, std::vector<uint32_t>>> sets;
  std::map<uint32_t, std::vector<uint32_t>> large;
  std::map<uint32_t, std::vector<uint32_t>> el_pair_tables;  // table 8 by element count
  struct Frame {
    uint32_t config;
    std::vector<Beat> beats;
  };
  std::vector<Frame> frames;
  std::vector<VelocityTarget> velocity;          // targets by scene frame
  std::map<uint32_t, uint32_t> velocity_number;  // number of each sequence frame in its timeline
  bool load(const std::string &dir);
};

// Velocity disambiguation fields of a ring entry
struct VelocityFields {
  int32_t doppler_full;  // record bits 171:160
  int32_t folded;        // signed folded bin d_s
  int32_t k;             // (doppler_full - d_s) / 128
  bool resolved, weak;   // record bits 222 and 223
};

struct VelocitySummary {
  bool on, no_map;   // summary flags 11 and 12
  uint32_t resolved; // bits 204:192
};

VelocityFields record_velocity(const uint32_t *words);
VelocitySummary summary_velocity(const uint32_t *words);

// VEL_CTRL value, and the address of one word of the velocity registers
inline uint32_t vel_ctrl(bool enable, uint32_t k_max) {
  return (enable ? 1u : 0u) | ((k_max & 0xF) << 8);
}
inline uint32_t vel_register(uint32_t word) { return MRS_REG_VEL_BASE + 4 * word; }

// Sparse byte memory
class Memory {
 public:
  void write(uint64_t addr, const uint8_t *data, uint64_t bytes, const uint8_t *strobe = nullptr);
  void read(uint64_t addr, uint8_t *data, uint64_t bytes) const;

 private:
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, 4096>>> pages_;
};

struct Region {
  uint64_t lo, hi;
  uint32_t kind;  // 1 read error, 2 write error, 4 write protect, 8 corrupt exponent
  uint32_t resp;  // 2 SLVERR, 3 DECERR
};

// Ring entry as the consumer took it from memory
struct Entry {
  uint32_t index;
  std::array<uint32_t, 8> words;
};

struct Settings {
  uint32_t latency_min = 80;
  uint32_t latency_max = 120;
  double aw_ready = 0.7;
  double w_ready = 0.7;
  double ar_ready = 0.7;
  double r_gap = 0.1;
  double stream_gap = 0.2;
  uint32_t consumer_interval = 200;
  uint32_t consumer_batch = 64;
  uint64_t watchdog = 400000;
  uint64_t progress = 0;
  bool cube_check = false;
  bool random_fill = false;
  bool selftest_check = true;  // STT registers after each frame with the tone on (+stt_check)
};

class Testbench {
 public:
  Testbench(int argc, char **argv, uint64_t seed, const Settings &settings,
            const std::string &coverage_name = "");
  ~Testbench();

  // Clock and resets
  void cycle();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  void reset_block(uint32_t cycles, bool axi_too, bool block_too = true);
  uint64_t now() const { return time_; }

  // APB
  uint32_t apb_read(uint32_t addr, int expect_err = -1);
  uint32_t apb_read_checked(uint32_t addr);
  void set_irq_check(bool on) { irq_check_ = on; }
  void apb_write(uint32_t addr, uint32_t data, int expect_err = -1, uint32_t strb = 0xF);
  void write_table(uint32_t id, uint32_t set, const std::vector<uint32_t> &words,
                   int expect_err = -1);
  void write_config(const std::vector<std::pair<uint32_t, uint32_t>> &config);
  void setup_ring(uint64_t base, uint32_t size_log);
  void commit(int expect_err = -1);
  void apb_write_over_reset(uint32_t addr, uint32_t data, uint32_t cycles, bool axi_too,
                            bool block_too, bool access_in_reset);
  void reset_begin(bool axi_too, bool block_too);

  // Stream
  void queue_beats(const std::vector<Beat> &beats);
  void clear_stream() { stream_queue_.clear(); }
  bool stream_idle() const { return stream_queue_.empty() && !stream_valid_; }
  uint64_t beats_accepted() const { return beats_accepted_; }
  uint64_t stream_stall_cycles() const { return stall_cycles_; }
  uint64_t longest_stream_stall() const { return longest_stall_; }

  // Injected-tone self-test
  void request_selftest(int expect_err = 0);
  bool frame_generated(uint32_t frame) const;
  bool frame_done_seen(uint32_t frame) const { return done_frames_.count(frame & 0xFFFF) != 0; }
  bool wait_frame_done(uint32_t frame, uint64_t limit);
  bool wait_admitted(uint32_t count, uint64_t limit);
  void check_selftest_registers();

  // Memory
  void add_region(uint64_t lo, uint64_t hi, uint32_t kind, uint32_t resp = 2);
  void add_corrupt_range(uint64_t lo, uint64_t hi);
  void clear_error_regions();
  void fill_random(uint64_t addr, uint64_t bytes, uint64_t seed);
  Memory &memory() { return memory_; }
  const std::array<uint64_t, 16> &bfp_exponents() const { return bfp_exponents_; }

  // Ring consumer and checks
  void consume();
  uint32_t frames_done() const { return frames_done_; }
  uint32_t records_checked() const { return records_checked_; }
  uint32_t entries_consumed() const { return ring_tail_; }
  const std::vector<Entry> &entries() const { return entries_; }
  bool ring_idle() const;
  void check_cubes(uint32_t frame);
  void check_registers_against_model(const std::vector<uint32_t> &addrs);
  void fail(const std::string &message);
  void note_fields(const uint32_t *words, const uint32_t *expected);
  void report_fields() const;
  uint32_t errors() const { return errors_; }
  mrs_model *model() { return model_; }
  Settings &settings() { return settings_; }
  std::mt19937_64 &rng() { return rng_; }
  bool irq() const;

  // Events seen at the ports
  uint64_t last_beat_time = 0;
  uint64_t last_summary_time = 0;
  uint64_t memory_writes_after_reset = 0;
  uint64_t first_beat_after_reset = 0;
  uint64_t reset_end() const { return reset_high_since_; }
  bool commit_seen = false;
  uint64_t read_beats[16] = {};
  uint64_t write_beats[16] = {};
  void report_traffic() const;
  std::function<void(uint32_t)> on_frame_done;

 private:
  struct WriteBurst {
    uint64_t addr;
    uint32_t id, len, beats;
    bool old_epoch;
    int64_t ring_index;
  };
  struct WBeat {
    std::array<uint32_t, 8> data;
    uint32_t strobe, last;
  };
  struct Response {
    uint64_t time;
    uint32_t id, resp;
    bool old_epoch;
    int64_t ring_index;
    uint64_t addr, bytes;
  };
  struct ReadBurst {
    uint64_t time, addr;
    uint32_t id, len, beat, resp;
    std::vector<uint8_t> data;
  };
  struct Channel {
    bool pending = false;
    uint64_t addr = 0;
    uint32_t id = 0, len = 0, size = 0, burst = 0;
    std::array<uint32_t, 8> data{};
    uint32_t strobe = 0, last = 0;
  };

  void drive();
  void sample();
  void check_request(const char *channel, uint64_t addr, uint32_t id, uint32_t len,
                     uint32_t size, uint32_t burst, bool write);
  bool read_length(uint64_t addr, uint32_t id, uint32_t beats) const;
  struct Context {
    uint32_t slot = 0;
    std::array<uint32_t, MRS_CFG_WORDS> cfg{};
  };
  std::vector<Context> recent_contexts() const;
  std::vector<std::array<uint32_t, MRS_CFG_WORDS>> buffer_contexts(uint64_t addr) const;
  void count_exponents(uint64_t addr, uint32_t id, const uint8_t *data, uint32_t beats);
  void corrupt_beats(uint64_t addr, uint8_t *data, uint32_t beats) const;
  int64_t cube_frame(uint64_t addr, bool range_cube) const;
  void cover_write(uint32_t id, uint64_t addr, const uint8_t *data, uint64_t bytes);
  void compare_signatures(uint32_t frame);
  void accept_aw();
  void accept_w();
  void accept_ar();
  void complete_writes();
  uint32_t region_resp(uint64_t addr, uint64_t bytes, uint32_t kind) const;
  bool protected_range(uint64_t addr, uint64_t bytes) const;
  uint32_t latency();
  void ring_write_done(const Response &response);
  void apb_transfer(bool write, uint32_t addr, uint32_t data, uint32_t strb, int expect_err,
                    uint32_t &rdata);
  void apply_apb();
  void progress() { last_progress_ = time_; }
  void between_cycles();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmrs_top> top_;
  mrs_model *model_;
  Settings settings_;
  std::mt19937_64 rng_;
  std::string coverage_name_;
  uint64_t time_ = 0;
  uint64_t last_progress_ = 0;
  uint32_t errors_ = 0;

  // Resets
  bool rst_n_ = false, axi_rst_n_ = false;
  bool drain_ = false;
  bool held_aw_ = false, held_ar_ = false;

  // Stream
  std::deque<Beat> stream_queue_;
  bool stream_valid_ = false;
  Beat stream_beat_{};
  uint64_t beats_accepted_ = 0;
  uint64_t stall_cycles_ = 0, stall_run_ = 0, longest_stall_ = 0;

  // APB
  bool apb_active_ = false;
  bool psel_ = false, penable_ = false, pwrite_ = false;
  uint32_t paddr_ = 0, pwdata_ = 0, pstrb_ = 0;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0, apb_model_rdata_ = 0;
  int apb_slverr_ = 0;
  bool irq_check_ = true;
  uint32_t irq_enable_ = 0;
  bool reset_started_ = false;
  uint64_t axi_reset_end_ = 0, ready_reported_ = ~0ull;
  bool in_reset_ = false, axi_in_reset_ = false, model_reset_due_ = false;
  bool drop_after_done_ = false, irq_before_ = false;
  uint64_t reset_low_since_ = 0, reset_high_since_ = 0;
  void reset_model();
  std::map<std::string, uint32_t> field_mismatches_;

  // AXI slave
  Memory memory_;
  std::vector<Region> regions_;
  Channel aw_prev_, w_prev_, ar_prev_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<WBeat> w_queue_;
  std::vector<Response> b_pending_;
  std::vector<ReadBurst> r_pending_;
  std::map<uint32_t, uint64_t> b_last_time_, r_last_time_;
  bool b_valid_ = false, r_valid_ = false;
  Response b_current_{};
  size_t r_current_ = 0;
  uint32_t reads_outstanding_ = 0, writes_outstanding_ = 0;
  int64_t w_beats_owed_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> writes_in_flight_;
  std::array<uint64_t, 16> bfp_exponents_{};
  std::vector<Context> epoch_contexts_;

  // Ring
  uint64_t ring_base_ = 0;
  uint32_t ring_size_log_ = 4;
  uint32_t ring_tail_ = 0;
  uint32_t ring_tail_register_ = 0;
  uint64_t ring_writes_issued_ = 0;
  uint64_t ring_responses_ = 0;
  std::vector<bool> ring_failed_;
  uint32_t ring_head_seen_ = 0;
  uint32_t frames_done_ = 0;
  uint32_t records_checked_ = 0;
  std::vector<Entry> entries_;
  bool in_consume_ = false;
  uint64_t next_consume_ = 0;

  // Frames whose summary response came since the reset, and the self-test check due
  std::set<uint32_t> done_frames_;
  bool stt_check_due_ = false;
  uint64_t stt_due_time_ = 0;

  // Signatures of the writes seen at the port, by frame: range cube, Doppler cube, records
  std::map<uint32_t, std::array<uint32_t, 3>> write_signatures_;
};

}  // namespace mrs_tb

#endif
