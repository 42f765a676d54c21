// Memory engine testbench package

`timescale 1ns / 1ps

package mem_tb_pkg;
  import mrs_pkg::*;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    longint addr;
    int     len;
  } burst_t;

  // Knobs, set by the test
  int err_permille = 0;
  int arready_pct = 100;
  int awready_pct = 100;
  int wready_pct = 100;
  int rvalid_pct = 100;
  int bvalid_pct = 100;
  int lat_min = 80;
  int lat_max = 120;
  bit traffic_on = 0;
  bit any_slot = 0;
  int gen_pct[8];
  int data_pct[8];
  int max_inflight[8];
  int block_max = 2;
  int tx_max = 3;
  int range_max = 2;
  int doppler_max = 16;
  int wide_pct = 10;
  int churn_gap = 0;
  int sig_clear_pct = 0;

  // Layout registers, mirrored into the configuration
  longint rc_base[2];
  longint dc_base[2];
  longint ring_base;
  int ring_size_log;

  // Results
  longint cycle = 0;
  int errors = 0;
  int inflight[8];
  int done_xfers[8];
  int refused_xfers[8];
  int error_xfers[8];
  int first_cycle_accepts = 0;
  bit refusal_times[longint];
  burst_t exp_bursts[8][$];

  // Loop counts at the edges of the BFP tile bursts
  localparam int LOOP_EDGES[7] = '{1, 31, 32, 33, 64, 127, 128};

  // Results of BFP runs
  int pending_format[8][2];
  longint mixed_cycles = 0;
  longint mixed_client_cycles[8];
  int bfp_done[8];
  int bfp_refused[8];
  int bfp_tile_loops[int];
  int bfp_snap_slots[int];
  int bfp_snap_split[int];
  int context_changes = 0;

  // Signature checks and clears, per client and slot
  int sig_checks = 0;
  int sig_clears[8][2];
  int sig_interleaved[8];

  // Memory as the model holds it, and as the testbench expects it
  beat_t model_mem[longint];
  beat_t exp_mem[longint];
  beat_t alt_mem[longint][$];
  int reconciled = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // CRC-32 of zlib, bit by bit: reflected polynomial, preset and final
  // complement left to the caller
  function automatic bit [31:0] crc_byte(bit [31:0] state, bit [7:0] value);
    for (int i = 0; i < 8; i++) begin
      bit feedback;
      feedback = state[0] ^ value[i];
      state = state >> 1;
      if (feedback) begin
        state ^= 32'hEDB8_8320;
      end
    end
    return state;
  endfunction

  // A beat goes in as 32 bytes, byte 0 first
  function automatic bit [31:0] crc_beat(bit [31:0] state, beat_t beat);
    for (int i = 0; i < AXI_BEAT_BYTES; i++) begin
      state = crc_byte(state, beat[8*i+:8]);
    end
    return state;
  endfunction

  // The check value of CRC-32 ("123456789" gives 0xCBF43926) proves the
  // reference before any signature is compared with it
  function automatic void check_crc_reference();
    string     text;
    bit [31:0] state;
    text  = "123456789";
    state = '1;
    for (int i = 0; i < text.len(); i++) begin
      state = crc_byte(state, text[i]);
    end
    if (~state != 32'hCBF4_3926) begin
      fail($sformatf("CRC reference gives 0x%08h for the check string", ~state));
    end
  endfunction

  // Contents of a beat that was never written
  function automatic beat_t pattern(longint beat_addr);
    bit    [63:0] x;
    beat_t        v;
    x = 64'(beat_addr) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    for (int i = 0; i < AXI_DATA_W / 64; i++) begin
      x ^= x >> 29;
      x *= 64'hBF58_476D_1CE4_E5B9;
      x ^= x >> 32;
      v[i*64+:64] = x;
    end
    return v;
  endfunction

  // Pages that answer with an error
  function automatic logic [1:0] page_resp(longint page);
    bit [63:0] h;
    h = 64'(page) * 64'hD6E8_FEB8_6659_FD93;
    h ^= h >> 31;
    h *= 64'h94D0_49BB_1331_11EB;
    h ^= h >> 29;
    if (int'(h % 1000) < err_permille) begin
      return h[40] ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic bit beat_error(longint beat_addr);
    return page_resp(beat_addr >> 7) != AXI_RESP_OKAY;
  endfunction

  function automatic beat_t expected(longint beat_addr);
    return exp_mem.exists(beat_addr) ? exp_mem[beat_addr] : pattern(beat_addr);
  endfunction

  function automatic beat_t model_read(longint beat_addr);
    return model_mem.exists(beat_addr) ? model_mem[beat_addr] : pattern(beat_addr);
  endfunction

  // A value that an interrupted write may or may not have left
  function automatic bit allowed(longint beat_addr, beat_t value);
    if (value == expected(beat_addr)) begin
      return 1;
    end
    if (alt_mem.exists(beat_addr)) begin
      foreach (alt_mem[beat_addr][i]) begin
        if (alt_mem[beat_addr][i] == value) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Settle the beats of writes cut by a reset, once nothing is in flight
  function automatic void reconcile();
    longint keys[$];
    foreach (alt_mem[a]) begin
      keys.push_back(a);
    end
    foreach (keys[k]) begin
      beat_t actual;
      actual = model_read(keys[k]);
      if (!allowed(keys[k], actual)) begin
        fail($sformatf(
             "beat 0x%0h after reset holds neither its old nor a cut write's data",
             keys[k] * AXI_BEAT_BYTES
             ));
      end
      exp_mem[keys[k]] = actual;
    end
    alt_mem.delete();
    reconciled++;
  endfunction

  // Layout rules of the specification, in byte addresses
  function automatic longint rc_unit_addr(int slot, int b, int t, int l);
    return rc_base[slot] + ((longint'(b) * 12 + t) * 128 + l) * 128;
  endfunction

  function automatic longint tile_addr(int slot, int b, int t);
    return rc_base[slot] + (longint'(b) * 12 + t) * 16384;
  endfunction

  function automatic longint dc_unit_addr(int slot, int r, int d, int g);
    return dc_base[slot] + ((longint'(r) * 128 + d) * 192 + 32 * g) * 4;
  endfunction

  function automatic longint snap_addr(int slot, int r, int d);
    return dc_base[slot] + (longint'(r) * 128 + d) * 768;
  endfunction

  function automatic longint ring_addr(int entry);
    return ring_base + longint'(entry % (1 << ring_size_log)) * 32;
  endfunction

  // Layout rules of the BFP format
  function automatic longint bfp_rc_unit_addr(int slot, int b, int p, int l);
    return rc_base[slot] + ((longint'(b) * 6 + p) * 128 + l) * 128;
  endfunction

  function automatic longint bfp_tile_addr(int slot, int b, int p);
    return rc_base[slot] + ((longint'(b) * 6 + p) * 128) * 128;
  endfunction

  function automatic longint bfp_dc_unit_addr(int slot, int r, int d, int q);
    return dc_base[slot] + (longint'(r) * 128 + d) * 384 + q * 128;
  endfunction

  function automatic longint bfp_snap_addr(int slot, int r, int d);
    return dc_base[slot] + (longint'(r) * 128 + d) * 384;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int bfp_tile_beats(int loops);
    return 4 * loops;
  endfunction

  function automatic int bfp_snap_beats(int slots);
    return 4 * ceil_div(slots, 4);
  endfunction

  // True when a transfer runs past the end of its first 4 KB page
  function automatic bit crosses_page(longint addr, int beats);
    return (addr % 4096) + longint'(beats) * AXI_BEAT_BYTES > 4096;
  endfunction

  // Bursts of a BFP tile: ceil(N_l / 32) bursts of 32 units, the last one shorter
  function automatic void push_tile_bursts(int id, longint addr, int loops);
    for (int k = 0; k < ceil_div(loops, 32); k++) begin
      int unit_count;
      unit_count = (loops - 32 * k < 32) ? loops - 32 * k : 32;
      exp_bursts[id].push_back('{addr: addr + longint'(k) * 4096, len: 4 * unit_count - 1});
    end
  endfunction


  // Bursts of a contiguous transfer, cut at every 4 KB boundary
  function automatic void push_bursts(int id, longint addr, int beats);
    while (beats > 0) begin
      int room;
      int n;
      room = int'((4096 - (addr % 4096)) / AXI_BEAT_BYTES);
      n = (beats < room) ? beats : room;
      exp_bursts[id].push_back('{addr: addr, len: n - 1});
      addr += longint'(n) * AXI_BEAT_BYTES;
      beats -= n;
    end
  endfunction

endpackage
