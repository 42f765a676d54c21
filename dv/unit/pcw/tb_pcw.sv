// Point-cloud writer testbench

module tb_pcw;
  import mrs_pkg::*;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #5 clk = !clk;

  mrs_cfg_if cfg ();
  mrs_stage_if angle_stage ();
  mrs_wr_if ring_wr ();
  mrs_evt_if evt ();
  mrs_sig_if sig ();

  mrs_hs_if #(
    .W($bits(mrs_meta_t))
  ) meta (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_bf_res_t))
  ) bf_res (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml1_res_t))
  ) dml1_res (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml2_res_t))
  ) dml2_res (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dmle_res_t))
  ) dmle_res (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_pcw u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .angle_stage(angle_stage),
    .meta       (meta),
    .bf_res     (bf_res),
    .dml1_res   (dml1_res),
    .dml2_res   (dml2_res),
    .dmle_res   (dmle_res),
    .ring_wr    (ring_wr),
    .evt        (evt),
    .sig        (sig)
  );

  task automatic fail(input string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frame scenarios and the expected ring entries, from the specification
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [7:0]  range_bin;
    logic [6:0]  doppler;
    logic [8:0]  snr;
    logic [15:0] noise;
    bit          read_error;
    bit          format_error;
    logic [2:0]  el_beam;
    logic [7:0]  el_frac;
    logic [8:0]  beam_snr;
    logic [5:0]  az_beam;
    logic [7:0]  index;
    logic [7:0]  frac;
    bit          edge_hit;
    bit          requested;
    bit          capped;
    bit          two;
    logic [7:0]  index_a;
    logic [7:0]  index_b;
    bit          weak_rotation;
    logic [3:0]  rotation;
    logic [4:0]  ddm_exp;
    logic [11:0] doppler_full;
    logic [1:0]  el_count;
    logic [5:0]  el_index;
    logic [7:0]  el_dml_frac;
    logic [5:0]  el_index2;
    bit          el_edge;
    bit          vel_resolved;
    bit          vel_weak;
    int          vel_k;
  } det_t;

  typedef struct {
    int         frame;
    bit         slot;
    bit         aborted;
    bit         ddm;
    int         sub_bands;
    bit         dmle;
    bit         vel;
    int         vel_k_max;
    bit         vel_no_map;
    mrs_fstat_t fstat;
    int         total;
    int         drops;
    det_t       dets[$];

    // Self-test settings, the cube signatures of the frame's slot, and the
    // end marker's flag for a tone cell dropped by the list overflow
    bit          generated;
    bit          tone_add;
    bit          check_cell;
    logic [7:0]  check_range;
    logic [6:0]  check_doppler;
    logic [8:0]  check_snr;
    logic [7:0]  check_az;
    logic [7:0]  check_az_tol;
    logic [2:0]  sig_enable;
    logic [31:0] sig_expected[3];
    logic [31:0] rc_sig;
    logic [31:0] dc_sig;
    bit          tone_dropped;
  } frame_t;

  // One expected entry. A summary is completed when its write is seen.
  typedef struct {
    bit           summary;
    int           frame_index;
    logic [255:0] data;
  } entry_t;

  frame_t frames         [$];
  entry_t expected       [$];
  int     failed_of_frame[int];

  function automatic logic [255:0] record_bits(input frame_t f, input int seq, input det_t d);
    logic [255:0] e = '0;
    bit two = d.requested && d.two && !d.read_error;
    logic [7:0] flags = '0;
    e[15:0]  = 16'(f.frame);
    e[28:16] = 13'(seq);
    e[31:30] = 2'd1;
    e[39:32] = d.range_bin;
    e[46:40] = d.doppler;
    e[49:48] = two ? 2'd2 : 2'd1;
    flags[0] = d.edge_hit && !two && !d.read_error;
    flags[1] = d.read_error;
    flags[2] = d.requested;
    flags[3] = d.capped;
    flags[4] = f.fstat.range_overflow || f.fstat.doppler_overflow;
    flags[5] = f.fstat.tile_read_error;
    flags[6] = d.format_error;
    flags[7] = d.weak_rotation;
    e[63:56] = flags;
    if (!d.read_error) begin
      e[71:64]   = two ? d.index_a : d.index;
      e[79:72]   = (two || d.edge_hit) ? 8'd0 : d.frac;
      e[87:80]   = two ? d.index_b : 8'd0;
      e[98:96]   = d.el_beam;
      e[111:104] = d.el_frac;
      e[120:112] = d.beam_snr;
    end
    e[136:128] = d.snr;
    e[159:144] = d.noise;
    e[224]     = f.generated;
    e[171:160] = d.doppler_full;
    e[179:176] = d.rotation;
    e[188:184] = d.ddm_exp;
    if (f.dmle && !d.read_error) begin
      e[193:192] = d.el_count;
      e[194]     = d.el_edge && d.el_count == 2'd1;
      e[205:200] = d.el_index;
      e[215:208] = (d.el_count == 2'd1 && !d.el_edge) ? d.el_dml_frac : 8'd0;
      e[221:216] = (d.el_count == 2'd2) ? d.el_index2 : 6'd0;
    end

    // Unwrapped Doppler index and flags, kept for a failed snapshot
    if (f.vel) begin
      int folded = (d.doppler < 64) ? int'(d.doppler) : int'(d.doppler) - 128;
      e[171:160] = 12'(folded + 128 * d.vel_k);
      e[222]     = d.vel_resolved;
      e[223]     = d.vel_weak;
    end
    return e;
  endfunction

  function automatic logic [255:0] summary_bits(input frame_t f, input int failed);
    logic [255:0] e = '0;
    int n = f.dets.size();
    int requests = 0;
    int read_errors = 0;
    int el_pairs = 0;
    int vel_resolved = 0;
    bit capped = 0;
    bit format_error = f.fstat.format_error;
    logic [12:0] flags = '0;
    foreach (f.dets[i]) begin
      requests += f.dets[i].requested;
      read_errors += f.dets[i].read_error;
      capped |= f.dets[i].capped;
      format_error |= f.dets[i].format_error;
      el_pairs += f.dmle && !f.dets[i].read_error && f.dets[i].el_count == 2'd2;
      vel_resolved += f.vel && f.dets[i].vel_resolved;
    end
    flags[0] = f.aborted || f.fstat.aborted;
    flags[1] = f.fstat.tile_read_error;
    flags[2] = f.fstat.cube_write_error;
    flags[3] = f.fstat.range_overflow;
    flags[4] = f.fstat.doppler_overflow;
    flags[5] = f.drops != 0;
    flags[6] = capped;
    flags[7] = read_errors != 0;
    flags[8] = format_error;
    flags[9] = f.ddm;
    flags[10] = f.dmle;
    flags[11] = f.vel;
    flags[12] = f.vel && f.vel_no_map;
    e[15:0] = 16'(f.frame);
    e[28:16] = 13'(n);
    e[31:30] = 2'd2;
    e[44:32] = 13'(n);
    e[63:48] = 16'(f.total);
    e[79:64] = 16'(f.drops);
    e[95:80] = 16'(failed);
    e[108:96] = 13'(requests);
    e[124:112] = flags;
    e[143:128] = f.fstat.range_overflow_count;
    e[159:144] = f.fstat.doppler_overflow_count;
    e[175:160] = 16'(read_errors);
    e[188:176] = 13'(el_pairs);
    e[204:192] = 13'(vel_resolved);

    // Self-test flags and outcomes
    if (tone_on(f)) begin
      logic [1:0] outcome[3];
      logic [2:0] cell_code;
      outcome = sig_outcomes(f);
      cell_code = cell_outcome(f);
      e[125] = 1'b1;
      e[126] = f.generated;
      e[127] = check_failed(f);
      e[209:208] = outcome[0];
      e[211:210] = outcome[1];
      e[213:212] = outcome[2];
      e[218:216] = cell_code;
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Self-test reference: CRC-32 bit by bit and the check rules
  // ---------------------------------------------------------------------------

  function automatic bit [31:0] crc_byte(input bit [31:0] state, input bit [7:0] value);
    for (int i = 0; i < 8; i++) begin
      bit feedback = state[0] ^ value[i];
      state = state >> 1;
      if (feedback) state ^= 32'hEDB8_8320;
    end
    return state;
  endfunction

  // The check string of CRC-32 gives 0xCBF43926
  function automatic bit crc_reference_ok();
    string text = "123456789";
    bit [31:0] state = '1;
    for (int i = 0; i < text.len(); i++) state = crc_byte(state, text[i]);
    return ~state == 32'hCBF4_3926;
  endfunction

  function automatic bit tone_on(input frame_t f);
    return f.tone_add || f.generated;
  endfunction

  // Records of the frame as written, frame and seq taken as zero, 32 bytes each
  function automatic logic [31:0] records_signature(input frame_t f);
    bit [31:0] state = '1;
    foreach (f.dets[i]) begin
      logic [255:0] e = record_bits(f, i, f.dets[i]);
      e[28:0] = '0;
      for (int b = 0; b < 32; b++) state = crc_byte(state, e[8*b+:8]);
    end
    return ~state;
  endfunction

  function automatic bit record_at_cell(input frame_t f, input logic [255:0] e);
    int az = int'(e[71:64]);
    int distance = (az > int'(f.check_az)) ? az - int'(f.check_az) : int'(f.check_az) - az;
    return e[39:32] == f.check_range && e[46:40] == f.check_doppler && !e[57] && !e[62] &&
           e[120:112] >= f.check_snr && distance <= int'(f.check_az_tol);
  endfunction

  function automatic logic [2:0] cell_outcome(input frame_t f);
    bit passed = 0;
    if (!tone_on(f) || !f.check_cell) return 3'd0;
    if (f.aborted || f.fstat.aborted) return 3'd3;
    foreach (f.dets[i]) passed |= record_at_cell(f, record_bits(f, i, f.dets[i]));
    if (passed) return 3'd1;
    if (f.tone_dropped) return 3'd4;
    return 3'd2;
  endfunction

  function automatic logic [31:0] frame_signature(input frame_t f, input int index);
    case (index)
      0: return f.rc_sig;
      1: return f.dc_sig;
      default: return records_signature(f);
    endcase
  endfunction

  typedef logic [1:0] outcomes_t[3];

  function automatic outcomes_t sig_outcomes(input frame_t f);
    outcomes_t outcome;
    for (int i = 0; i < 3; i++) begin
      if (!tone_on(f) || !f.sig_enable[i]) outcome[i] = 2'd0;
      else if (f.aborted || f.fstat.aborted) outcome[i] = 2'd3;
      else if (frame_signature(f, i) == f.sig_expected[i]) outcome[i] = 2'd1;
      else outcome[i] = 2'd2;
    end
    return outcome;
  endfunction

  function automatic bit check_failed(input frame_t f);
    outcomes_t outcome = sig_outcomes(f);
    return cell_outcome(f) == 3'd2 || outcome[0] == 2'd2 || outcome[1] == 2'd2 ||
           outcome[2] == 2'd2;
  endfunction

  // STT_STATUS as the register block stores it
  function automatic logic [31:0] stt_status_bits(input frame_t f);
    logic [31:0] v = '0;
    outcomes_t outcome = sig_outcomes(f);
    v[15:0]  = 16'(f.frame);
    v[17:16] = outcome[0];
    v[19:18] = outcome[1];
    v[21:20] = outcome[2];
    v[26:24] = cell_outcome(f);
    v[27]    = f.generated;
    v[28]    = check_failed(f);
    return v;
  endfunction

  // Cube signatures of a frame's slot, from its number rather than from the
  // random streams, so that the stimulus of the older steps stays as it was
  function automatic logic [31:0] cube_signature(input int number, input int kind);
    bit [63:0] x = 64'(number) * 64'h9E37_79B9_7F4A_7C15 + 64'(kind) * 64'hC2B2_AE3D_27D4_EB4F;
    x ^= x >> 29;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 32;
    return x[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Random draws
  // ---------------------------------------------------------------------------

  // Every draw is a statement of its own. The simulator's optimized build
  // evaluated a draw in the unselected arm of a conditional operator, and the
  // coverage build did not, so the stimulus of a seed depended on the build.
  localparam int FRAME_DRAWS = 13;
  localparam int DET_DRAWS = 28;

  // Draws of make_frame alone, without the abort and size picks of run_frames
  localparam int MAKE_DRAWS = FRAME_DRAWS - 2;

  // Each process draws from its own generator, seeded from the test seed
  function automatic int unsigned stream_seed(input int stream);
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    return 32'(seed) * 32'd16 + 32'(stream);
  endfunction

  // Replay the draws a frame should have taken and compare the generator state
  task automatic check_draws(input string start_state, input int draws, input int number);
    string end_state = process::self().get_randstate();
    process::self().set_randstate(start_state);
    repeat (draws) void'($urandom);
    if (process::self().get_randstate() != end_state) begin
      fail($sformatf("frame %0d did not take exactly %0d random draws", number, draws));
    end
    process::self().set_randstate(end_state);
  endtask

  localparam int VEL_K_MAX_TB = 15;

  int pct_requested = 30;
  int pct_read_error = 10;
  int pct_ddm = 0;
  int pct_dmle = 30;
  int pct_vel = 0;
  int pct_no_map = 20;

  // Demultiplexer fields of a detection: rotation q0, exponent e and the weak
  // flag, with the full Doppler index d_s + 128 q0 wrapped to -64 M to 64 M - 1.
  // A TDM detection has none, and a failed DDM snapshot keeps only d_s.
  function automatic det_t set_ddm(input det_t d, input bit ddm, input int sub_bands,
                                   input int rotation, input int ddm_exp, input bit weak_rotation);
    int folded = (d.doppler < 64) ? int'(d.doppler) : int'(d.doppler) - 128;
    int full = folded + 128 * rotation;
    if (full >= 64 * sub_bands) full -= 128 * sub_bands;
    d.weak_rotation = 0;
    d.rotation = '0;
    d.ddm_exp = '0;
    d.doppler_full = '0;
    if (ddm && d.read_error) begin
      d.doppler_full = 12'(folded);
    end else if (ddm) begin
      d.weak_rotation = weak_rotation;
      d.rotation = 4'(rotation);
      d.ddm_exp = 5'(ddm_exp);
      d.doppler_full = 12'(full);
    end
    return d;
  endfunction

  // Elevation result of a computed detection: one target inside the grid or at
  // an edge, or a pair. The unit skips the detection, and gives a zero result,
  // when the frame has the feature off or the snapshot failed.
  function automatic det_t set_dmle(input det_t d, input int kind, input int first,
                                    input int second, input logic [7:0] frac, input bit side);
    d.el_index2 = '0;
    d.el_dml_frac = '0;
    d.el_edge = 0;
    if (kind < 4) begin
      d.el_count = 2'd1;
      d.el_index = 6'(1 + first % (N_EL_STEER - 2));
      d.el_dml_frac = frac;
    end else if (kind == 4) begin
      d.el_count = 2'd1;
      d.el_index = side ? 6'(N_EL_STEER - 1) : 6'd0;
      d.el_edge = 1;
    end else begin
      if (second >= first) second++;
      d.el_count = 2'd2;
      d.el_index = 6'((first < second) ? first : second);
      d.el_index2 = 6'((first < second) ? second : first);
    end
    return d;
  endfunction

  function automatic mrs_dmle_res_t dmle_result(input frame_t f, input det_t d);
    mrs_dmle_res_t r = '0;
    if (!f.dmle || d.read_error) return r;
    r.count = d.el_count;
    r.index = d.el_index;
    r.frac = d.el_dml_frac;
    r.index2 = d.el_index2;
    r.edge_hit = d.el_edge;
    return r;
  endfunction

  // Velocity disambiguation result of a detection: resolved with a wrap count
  // from -K to K (0 included), weak, or unresolved. A frame with the feature
  // off or without a usable kept map resolves nothing.
  function automatic det_t set_vel(input det_t d, input bit vel, input bit no_map, input int kind,
                                   input int k);
    d.vel_resolved = 0;
    d.vel_weak = 0;
    d.vel_k = 0;
    if (!vel || no_map) return d;
    if (kind < 6) begin
      d.vel_resolved = 1;
      d.vel_k = k;
    end else if (kind < 8) begin
      d.vel_weak = 1;
    end
    return d;
  endfunction

  function automatic det_t random_det(input bit ddm, input int sub_bands, input bit vel = 0,
                                      input int vel_k_max = 0, input bit no_map = 0);
    det_t d;
    int unsigned capped_pick;
    int unsigned format_pick;
    int unsigned rotation_pick;
    int unsigned exp_pick;
    int unsigned weak_pick;
    int unsigned el_kind_pick;
    int unsigned el_first_pick;
    int unsigned el_second_pick;
    int unsigned el_dml_frac_pick;
    int unsigned el_side_pick;
    int unsigned vel_kind_pick;
    int unsigned vel_k_pick;
    d.range_bin = 8'($urandom);
    d.doppler = 7'($urandom);
    d.snr = 9'($urandom);
    d.noise = 16'($urandom);
    d.read_error = $urandom_range(99, 0) < pct_read_error;
    format_pick = $urandom_range(1, 0);
    d.format_error = d.read_error && format_pick == 1;
    d.el_beam = 3'($urandom);
    d.el_frac = 8'($urandom);
    d.beam_snr = 9'($urandom);
    d.az_beam = 6'($urandom);
    d.index = 8'($urandom);
    d.frac = 8'($urandom);
    d.edge_hit = $urandom_range(9, 0) == 0;
    d.requested = $urandom_range(99, 0) < pct_requested;
    capped_pick = $urandom_range(9, 0);
    d.capped = !d.requested && capped_pick == 0;
    d.two = 1'($urandom);
    d.index_a = 8'($urandom);
    d.index_b = 8'($urandom);
    rotation_pick = $urandom_range(N_TX_MAX - 1, 0);
    exp_pick = $urandom_range(22, 0);
    weak_pick = $urandom_range(1, 0);
    d = set_ddm(d, ddm, sub_bands, int'(rotation_pick) % sub_bands, int'(exp_pick) - 16,
                weak_pick == 1);
    el_kind_pick = $urandom_range(9, 0);
    el_first_pick = $urandom_range(N_EL_STEER - 1, 0);
    el_second_pick = $urandom_range(N_EL_STEER - 2, 0);
    el_dml_frac_pick = $urandom;
    el_side_pick = $urandom_range(1, 0);
    d = set_dmle(d, int'(el_kind_pick), int'(el_first_pick), int'(el_second_pick),
                 8'(el_dml_frac_pick), el_side_pick == 1);
    vel_kind_pick = $urandom_range(9, 0);
    vel_k_pick = $urandom_range(2 * VEL_K_MAX_TB, 0);
    d = set_vel(d, vel, no_map, int'(vel_kind_pick),
                int'(vel_k_pick) % (2 * vel_k_max + 1) - vel_k_max);
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Result sources with random gaps
  // ---------------------------------------------------------------------------

  mrs_meta_t     meta_q       [$];
  mrs_bf_res_t   bf_q         [$];
  mrs_dml1_res_t dml1_q       [$];
  mrs_dml2_res_t dml2_q       [$];
  mrs_dmle_res_t dmle_q       [$];
  int            gap_pct = 50;

  // Gaps of the elevation results alone, or -1 to follow the others
  int            dmle_gap_pct = -1;

  // Set by the reset step, so that the sources offer their heads in reset and
  // a result taken there would be seen
  bit            offer_in_reset = 0;

  // Set by a step that holds the design for millions of cycles with no
  // traffic. The drivers stop waking at every cycle, which would take most
  // of the run time, and the checks go on.
  bit            drivers_idle = 0;

  task automatic queue_records(input frame_t f);
    foreach (f.dets[i]) begin
      det_t d = f.dets[i];
      mrs_meta_t m = '0;
      mrs_bf_res_t b;
      mrs_dml1_res_t r1;
      mrs_dml2_res_t r2;
      m.det.range = d.range_bin;
      m.det.doppler = d.doppler;
      m.det.snr = d.snr;
      m.det.noise = d.noise;
      m.read_error = d.read_error;
      m.format_error = d.format_error;
      m.ddm.weak_rotation = d.weak_rotation;
      m.ddm.rotation = d.rotation;
      m.ddm.exp = d.ddm_exp;
      m.ddm.doppler_full = d.doppler_full;
      if (f.vel) begin
        m.vel.resolved = d.vel_resolved;
        m.vel.weak_rival = d.vel_weak;
        m.vel.k = VEL_KS_W'(d.vel_k);
      end
      m.total = 16'($urandom);
      m.drops = 16'($urandom);
      meta_q.push_back(m);
      b.az_beam  = d.az_beam;
      b.el_beam  = d.el_beam;
      b.el_frac  = d.el_frac;
      b.beam_snr = d.beam_snr;
      bf_q.push_back(b);
      r1.index = d.index;
      r1.frac = d.frac;
      r1.edge_hit = d.edge_hit;
      r1.requested = d.requested;
      r1.capped = d.capped;
      dml1_q.push_back(r1);
      if (d.requested) begin
        r2.two = d.two;
        r2.index_a = d.index_a;
        r2.index_b = d.index_b;
        dml2_q.push_back(r2);
      end
      dmle_q.push_back(dmle_result(f, d));
    end
  endtask

  task automatic queue_end(input frame_t f);
    mrs_meta_t   m = '0;
    int unsigned filler_low;
    int unsigned filler_high;
    filler_low = $urandom;
    filler_high = $urandom;
    m.is_end = 1'b1;
    m.det = $bits(mrs_det_t)'({filler_high, filler_low});
    m.read_error = 1'($urandom);
    m.total = 16'(f.total);
    m.drops = 16'(f.drops);
    m.vel_no_map = f.vel && f.vel_no_map;
    m.tone_dropped = f.tone_dropped;
    meta_q.push_back(m);
  endtask

  // Each source offers its head with random gaps and holds it until taken. The
  // handshake is sampled in the middle of the cycle that it completes.
  function automatic int dmle_gap();
    return (dmle_gap_pct < 0) ? gap_pct : dmle_gap_pct;
  endfunction

  `define TB_SOURCE(port, queue, stream, gap) \
  initial begin \
    bit taken; \
    int unsigned gap_pick; \
    taken = 1'b0; \
    port.valid = 1'b0; \
    port.data = '0; \
    process::self().srandom(stream_seed(stream)); \
    forever begin \
      if (drivers_idle) @(negedge drivers_idle); \
      @(negedge clk); \
      gap_pick = $urandom_range(99, 0); \
      if (taken) void'(queue.pop_front()); \
      if (!rst_n && !offer_in_reset) begin \
        port.valid = 1'b0; \
      end else if (!(port.valid && !taken)) begin \
        if (queue.size() > 0 && gap_pick >= gap) begin \
          port.valid = 1'b1; \
          port.data = queue[0]; \
        end else begin \
          port.valid = 1'b0; \
          port.data = '0; \
        end \
      end \
      #2; \
      taken = port.valid && port.ready && rst_n; \
    end \
  end

  `TB_SOURCE(meta, meta_q, 1, gap_pct)
  `TB_SOURCE(bf_res, bf_q, 2, gap_pct)
  `TB_SOURCE(dml1_res, dml1_q, 3, gap_pct)
  `TB_SOURCE(dml2_res, dml2_q, 4, gap_pct)
  `TB_SOURCE(dmle_res, dmle_q, 9, dmle_gap())

  // ---------------------------------------------------------------------------
  // Memory engine with random acceptance, in-order responses and errors
  // ---------------------------------------------------------------------------

  int ready_pct = 70;
  int latency_min = 1;
  int latency_max = 20;
  int error_pct = 10;
  int max_outstanding = 0;

  typedef struct {
    longint due;
    bit     error;
  } rsp_t;

  int     req_seen = 0;
  int     data_seen = 0;
  rsp_t   rsp_q               [$];
  bit     rsp_summary_flags   [$];
  int     rsp_frame           [$];
  longint last_due = 0;
  int     responses = 0;

  // ---------------------------------------------------------------------------
  // Software consumer
  // ---------------------------------------------------------------------------

  int     consume_pct = 30;
  bit     consumer_paused = 0;
  bit     pauses_wanted = 0;

  // Pause the consumer three times when a step asks for it. This runs as a
  // process of its own rather than a fork in the test steps, because the
  // simulator's function splitting of the coverage build breaks a large
  // coroutine that forks.
  initial begin
    int unsigned pause_cycles;
    int unsigned run_cycles;
    process::self().srandom(stream_seed(8));
    forever begin
      if (drivers_idle) @(negedge drivers_idle);
      @(negedge clk);
      if (pauses_wanted) begin
        repeat (3) begin
          pause_cycles = $urandom_range(600, 200);
          run_cycles = $urandom_range(200, 50);
          consumer_paused = 1;
          repeat (pause_cycles) @(negedge clk);
          consumer_paused = 0;
          repeat (run_cycles) @(negedge clk);
        end
        pauses_wanted = 0;
      end
    end
  end

  initial begin
    int unsigned consume_pick;
    int unsigned step_pick;
    cfg.ring_tail = '0;
    process::self().srandom(stream_seed(5));
    forever begin
      if (drivers_idle) @(negedge drivers_idle);
      @(negedge clk);
      consume_pick = $urandom_range(99, 0);
      step_pick = $urandom;
      if (!rst_n) begin
        cfg.ring_tail = '0;
      end else if (!consumer_paused && cfg.ring_tail != evt.ring_head &&
                   consume_pick < consume_pct) begin
        cfg.ring_tail = cfg.ring_tail + 32'd1 + step_pick % (evt.ring_head - cfg.ring_tail);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer stand-in
  // ---------------------------------------------------------------------------

  initial begin
    angle_stage.start = 1'b0;
    angle_stage.frame = '0;
    angle_stage.slot = 1'b0;
    angle_stage.aborted = 1'b0;
    cfg.fstat[0] = '0;
    cfg.fstat[1] = '0;
    cfg.ctx[0] = '0;
    cfg.ctx[1] = '0;
    cfg.configured = 1'b1;
    cfg.rc_owner[0] = OWNER_FREE;
    cfg.rc_owner[1] = OWNER_FREE;
    cfg.dc_owner[0] = OWNER_FREE;
    cfg.dc_owner[1] = OWNER_FREE;
    cfg.ring_base = '0;
    cfg.ring_size_log = 5'd4;
    cfg.coal_count = 16'd1;
    cfg.coal_timeout = '0;
  end

  int frames_started = 0;
  int frames_done = 0;

  // Start a frame and queue its records, with the results offered from the
  // start pulse on when results_first is set
  task automatic start_frame(input frame_t f, input bit results_first = 0);
    int index = frames.size();
    frames.push_back(f);
    foreach (f.dets[i]) entry_is_summary.push_back(0);
    entry_is_summary.push_back(1);
    foreach (f.dets[i]) begin
      entry_t e;
      e.summary = 0;
      e.frame_index = index;
      e.data = record_bits(f, i, f.dets[i]);
      expected.push_back(e);
    end
    begin
      entry_t e;
      e.summary = 1;
      e.frame_index = index;
      e.data = '0;
      expected.push_back(e);
    end
    failed_of_frame[index] = 0;
    if (results_first) queue_records(f);

    // Frame status and context are settled before the angle stage starts
    @(negedge clk);
    cfg.fstat[f.slot] = f.fstat;
    cfg.ctx[f.slot].ddm = f.ddm;
    cfg.ctx[f.slot].n_tx = 4'(f.sub_bands);
    cfg.ctx[f.slot].dmle = f.dmle;
    cfg.ctx[f.slot].vel = f.vel;
    cfg.ctx[f.slot].vel_k = VEL_K_W'(f.vel_k_max);
    cfg.ctx[f.slot].generated = f.generated;
    cfg.ctx[f.slot].tone_add = f.tone_add;
    cfg.ctx[f.slot].check_cell = f.check_cell;
    cfg.ctx[f.slot].check_range = f.check_range;
    cfg.ctx[f.slot].check_doppler = f.check_doppler;
    cfg.ctx[f.slot].check_snr = f.check_snr;
    cfg.ctx[f.slot].check_az = f.check_az;
    cfg.ctx[f.slot].check_az_tol = f.check_az_tol;
    cfg.ctx[f.slot].sig_enable = f.sig_enable;
    for (int i = 0; i < 3; i++) cfg.ctx[f.slot].sig_expected[i] = f.sig_expected[i];
    sig.rc_sig[f.slot] = f.rc_sig;
    sig.dc_sig[f.slot] = f.dc_sig;
    angle_stage.frame = 16'(f.frame);
    angle_stage.slot = f.slot;
    angle_stage.aborted = f.aborted;
    angle_stage.start = 1'b1;
    @(negedge clk);
    angle_stage.start = 1'b0;
    frames_started++;

    // Results may arrive at any time after the start
    if (!results_first) begin
      repeat ($urandom_range(5, 0)) @(negedge clk);
      queue_records(f);
    end
  endtask

  task automatic finish_frame(input frame_t f);
    queue_end(f);
    while (frames_done < frames_started) @(negedge clk);
    repeat ($urandom_range(10, 0)) @(negedge clk);
  endtask

  task automatic run_frame(input frame_t f);
    start_frame(f);
    finish_frame(f);
  endtask

  function automatic frame_t make_frame(input int number, input int count, input bit aborted);
    frame_t f;
    int unsigned fstat_low;
    int unsigned fstat_high;
    bit fstat_aborted;
    int unsigned drop_pick;
    int unsigned drop_count;
    int unsigned ddm_pick;
    int unsigned sub_band_pick;
    int unsigned dmle_pick;
    int unsigned vel_pick;
    int unsigned vel_k_max_pick;
    int unsigned no_map_pick;
    ddm_pick = $urandom_range(99, 0);
    sub_band_pick = $urandom_range(N_TX_MAX, DDM_M_MIN);
    fstat_low = $urandom;
    fstat_high = $urandom;
    fstat_aborted = 1'($urandom);
    drop_pick = $urandom_range(3, 0);
    drop_count = $urandom_range(500, 1);
    dmle_pick = $urandom_range(99, 0);
    vel_pick = $urandom_range(99, 0);
    vel_k_max_pick = $urandom_range(VEL_K_MAX_TB, 1);
    no_map_pick = $urandom_range(99, 0);
    f.frame = number;
    f.slot = 1'(number);
    f.aborted = aborted;
    f.fstat = $bits(mrs_fstat_t)'({fstat_high, fstat_low});
    f.fstat.aborted = aborted && fstat_aborted;
    f.drops = (drop_pick == 0) ? int'(drop_count) : 0;
    f.total = count + f.drops;
    f.ddm = ddm_pick < pct_ddm;
    f.sub_bands = int'(sub_band_pick);
    f.dmle = dmle_pick < pct_dmle;
    f.vel = !f.ddm && vel_pick < pct_vel;
    f.vel_k_max = int'(vel_k_max_pick);
    f.vel_no_map = f.vel && (aborted || no_map_pick < pct_no_map);
    for (int i = 0; i < count; i++)
      f.dets.push_back(random_det(f.ddm, f.sub_bands, f.vel, f.vel_k_max, f.vel_no_map));

    // Tone off, with settings that a frame with the tone on would act on
    f.generated = 0;
    f.tone_add = 0;
    f.check_cell = 1;
    f.check_range = 8'(number);
    f.check_doppler = 7'(number);
    f.check_snr = '0;
    f.check_az = '0;
    f.check_az_tol = 8'hFF;
    f.sig_enable = 3'b111;
    f.rc_sig = cube_signature(number, 0);
    f.dc_sig = cube_signature(number, 1);
    for (int i = 0; i < 3; i++) f.sig_expected[i] = cube_signature(number, 2 + i);
    f.tone_dropped = 0;
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at every cycle, sampled after the drivers of the falling edge
  // ---------------------------------------------------------------------------

  longint tail_prev;
  bit     summary_rsp_prev;
  bit     stt_prev;
  int     stt_frame_prev;
  int     stt_events = 0;
  int     cov_stt_sig[3][4];
  int     cov_stt_cell[5];
  int     cov_stt_failed = 0;
  int     cov_generated_records = 0;
  bit     error_rsp_prev;
  bit     fire_prev;
  int     coal_pending;
  longint coal_oldest;
  int     req_issued = 0;
  bit     req_valid_prev;
  bit     data_valid_prev;
  int     full_cycles = 0;
  int     full_wait = 0;
  int     records_irqs = 0;
  int     timeout_irqs = 0;
  int     outstanding;
  int     cov_pairs = 0;
  int     cov_edges = 0;
  int     cov_read_errors = 0;
  int     cov_capped = 0;
  int     cov_aborted = 0;
  int     cov_failed = 0;
  int     cov_drops = 0;
  int     cov_format_records = 0;
  int     cov_format_from_records = 0;
  int     cov_format_from_fstat = 0;
  int     cov_ddm_records = 0;
  int     cov_weak = 0;
  int     cov_negative_full = 0;
  int     cov_negative_exp = 0;
  int     cov_ddm_failed = 0;
  int     cov_ddm_summaries = 0;
  int     cov_ddm_aborted = 0;
  int     cov_tdm_summaries = 0;
  int     cov_el_singles = 0;
  int     cov_el_edges = 0;
  int     cov_el_pairs = 0;
  int     cov_el_skipped = 0;
  int     cov_el_summaries = 0;
  int     cov_el_pair_summaries = 0;
  int     cov_vel_resolved = 0;
  int     cov_vel_weak = 0;
  int     cov_vel_unresolved = 0;
  int     cov_vel_failed_kept = 0;
  int     cov_vel_full_min = 0;
  int     cov_vel_full_max = 0;
  int     cov_vel_summaries = 0;
  int     cov_vel_no_map = 0;
  int     cov_vel_aborted = 0;
  int     cov_vel_counted = 0;

  // Records whose inputs the writer has taken, and records it has issued
  int     records_taken = 0;
  int     records_issued = 0;
  int     reset_cycles = 0;
  int     offered_in_reset = 0;
  int     starts_after_reset = 0;
  bit     entry_is_summary    [$];
  bit     summary_owed = 0;

  initial begin
    int unsigned error_pick;
    int unsigned latency_pick;
    process::self().srandom(stream_seed(6));
    forever begin
      @(negedge clk);
      #2;
      if (!rst_n) begin
        // From the second cycle in reset the writer takes and issues nothing
        reset_cycles++;
        if (reset_cycles >= 2) begin
          if (meta.ready || bf_res.ready || dml1_res.ready || dml2_res.ready || dmle_res.ready) begin
            fail("result taken in reset");
          end
          if (ring_wr.req_valid || ring_wr.data_valid) fail("ring write issued in reset");
          if (evt.frame_done || evt.records_irq || evt.ring_write_error || evt.ring_full ||
              angle_stage.done || evt.stt_valid) begin
            fail("event output high in reset");
          end
          if (evt.ring_head !== '0) fail("RING_HEAD not cleared in reset");
          offered_in_reset += meta.valid;
        end
        req_seen  = 0;
        data_seen = 0;
        rsp_q.delete();
        responses = 0;
        coal_pending = 0;
        fire_prev = 0;
        summary_rsp_prev = 0;
        stt_prev = 0;
        error_rsp_prev = 0;
        req_valid_prev = 0;
        data_valid_prev = 0;
        tail_prev = 0;
        rsp_summary_flags.delete();
        rsp_frame.delete();
      end else begin
        bit     rsp;
        bit     rsp_error;
        bit     rsp_summary;
        int     rsp_index;
        bit     fire;
        int     threshold;
        longint size;
        if (reset_cycles > 0 && angle_stage.start && meta.valid) starts_after_reset++;
        reset_cycles = 0;
        cycle++;
        size = longint'(1) << cfg.ring_size_log;

        // Head, error and done pulses follow the responses by one cycle
        if (evt.ring_head !== 32'(responses))
          fail($sformatf("RING_HEAD %0d, expected %0d", evt.ring_head, responses));
        if (evt.ring_write_error !== error_rsp_prev) fail("ring_write_error pulse");
        if (evt.frame_done !== summary_rsp_prev) fail("frame_done pulse");
        if (angle_stage.done !== summary_rsp_prev) fail("angle_stage.done pulse");
        if (evt.records_irq !== fire_prev)
          fail($sformatf("records_irq %0b, expected %0b", evt.records_irq, fire_prev));
        if (summary_rsp_prev) frames_done++;

        // Self-test result with the frame-done pulse of a frame with the tone on
        if (evt.stt_valid !== stt_prev) fail($sformatf("stt_valid %0b, expected %0b", evt.stt_valid,
                                                       stt_prev));
        if (stt_prev) begin
          frame_t      f;
          logic [31:0] status;
          outcomes_t   outcome;
          f = frames[stt_frame_prev];
          status = stt_status_bits(f);
          outcome = sig_outcomes(f);
          if (32'(evt.stt_status) !== status) begin
            fail($sformatf("frame %0d: STT status %08h, expected %08h", f.frame, evt.stt_status,
                           status));
          end
          for (int i = 0; i < 3; i++) begin
            if (evt.stt_sig[i] !== frame_signature(f, i)) begin
              fail($sformatf("frame %0d: signature %0d is %08h, expected %08h", f.frame, i,
                             evt.stt_sig[i], frame_signature(f, i)));
            end
            cov_stt_sig[i][outcome[i]]++;
          end
          cov_stt_cell[cell_outcome(f)]++;
          cov_stt_failed += check_failed(f);
          stt_events++;
        end

        // A request that appears for entry k was issued in the cycle before
        if (ring_wr.req_valid && !req_valid_prev) begin
          if (ring_wr.req.entry !== 16'(longint'(req_issued) % size)) begin
            fail($sformatf("entry index %0d, expected %0d", ring_wr.req.entry, req_issued % size));
          end
          if (longint'(req_issued) - tail_prev >= size) begin
            fail($sformatf(
                 "entry %0d issued with tail %0d and %0d entries", req_issued, tail_prev, size));
          end
          if (ring_wr.req.slot !== 1'b0 || ring_wr.req.tag !== '0) fail("request fields");
        end

        // Ring full: raised only without room, and whenever an entry waits without room
        if (evt.ring_full && longint'(req_issued) - tail_prev < size) fail("ring_full with room");
        if (evt.ring_full && records_taken == records_issued && !summary_owed)
          fail("ring_full with no entry waiting");
        if (records_taken > records_issued && longint'(req_issued) - tail_prev >= size) begin
          full_wait++;
          if (full_wait > 3 && !evt.ring_full)
            fail("ring_full low while the writer waits for room");
        end else begin
          full_wait = 0;
        end
        if (evt.ring_full) full_cycles++;

        // Request and data handshakes
        if (ring_wr.req_valid && ring_wr.req_ready) begin
          req_seen++;
        end
        if (ring_wr.data_valid && ring_wr.data_ready) begin
          entry_t e;
          if (expected.size() == 0) begin
            fail("write with no entry expected");
          end else begin
            e = expected.pop_front();
            if (e.summary)
              e.data = summary_bits(frames[e.frame_index], failed_of_frame[e.frame_index]);
            if (!ring_wr.data_last) fail("data beat without last");
            if (ring_wr.data !== e.data) begin
              fail($sformatf(
                   "entry %0d of frame %0d:\n  got      %h\n  expected %h",
                   data_seen,
                   frames[e.frame_index].frame,
                   ring_wr.data,
                   e.data
                   ));
            end
            data_seen++;
            if (!e.summary) begin
              cov_pairs += (e.data[49:48] == 2'd2);
              cov_edges += e.data[56];
              cov_read_errors += e.data[57];
              cov_capped += e.data[59];
              cov_format_records += e.data[62];
              cov_generated_records += e.data[224];
              if (frames[e.frame_index].ddm) begin
                cov_ddm_records++;
                cov_weak += e.data[63];
                cov_negative_full += e.data[171];
                cov_negative_exp += e.data[188];
                cov_ddm_failed += e.data[57];
              end
              if (frames[e.frame_index].dmle) begin
                cov_el_singles += (e.data[193:192] == 2'd1) && !e.data[194];
                cov_el_edges += e.data[194];
                cov_el_pairs += (e.data[193:192] == 2'd2);
                cov_el_skipped += (e.data[193:192] == 2'd0);
              end
              if (frames[e.frame_index].vel) begin
                cov_vel_resolved += e.data[222];
                cov_vel_weak += e.data[223];
                cov_vel_unresolved += !e.data[222] && !e.data[223];
                cov_vel_failed_kept += e.data[57] && (e.data[222] || e.data[223]);
                cov_vel_full_min += (e.data[171:160] == 12'(-1984));
                cov_vel_full_max += (e.data[171:160] == 12'(1983));
              end
            end else begin
              cov_format_from_fstat += e.data[120] && frames[e.frame_index].fstat.format_error;
              cov_format_from_records += e.data[120] && !frames[e.frame_index].fstat.format_error;
              cov_aborted += e.data[112];
              cov_failed += (e.data[95:80] != 0);
              cov_drops += e.data[117];
              cov_ddm_summaries += e.data[121];
              cov_ddm_aborted += e.data[121] && e.data[112];
              cov_tdm_summaries += !e.data[121];
              cov_el_summaries += e.data[122];
              cov_el_pair_summaries += (e.data[188:176] != 0);
              cov_vel_summaries += e.data[123];
              cov_vel_no_map += e.data[124];
              cov_vel_aborted += e.data[123] && e.data[112];
              cov_vel_counted += (e.data[204:192] != 0);
            end
            error_pick   = $urandom_range(99, 0);
            latency_pick = $urandom_range(latency_max, latency_min);
            rsp_q.push_back('{due: cycle + latency_pick, error: error_pick < error_pct});
            if (rsp_q[$].due <= last_due) rsp_q[$].due = last_due + 1;
            last_due = rsp_q[$].due;
            // Remember whether this write is a record, for the failed count
            rsp_summary_flags.push_back(e.summary);
            rsp_frame.push_back(e.frame_index);
          end
        end

        // Response of this cycle, only once both the request and the data are in
        rsp = ring_wr.rsp_valid;
        rsp_error = ring_wr.rsp_error;
        rsp_summary = 0;
        rsp_index = 0;
        if (rsp) begin
          rsp_summary = rsp_summary_flags.pop_front();
          rsp_index = rsp_frame.pop_front();
          if (rsp_error && !rsp_summary) failed_of_frame[rsp_index]++;
          responses++;
        end

        // Coalescing rule
        threshold = (cfg.coal_count == 0) ? 1 : int'(cfg.coal_count);
        fire = 0;
        if (coal_pending + (rsp && !rsp_summary) >= threshold) begin
          fire = 1;
        end
        if (coal_pending > 0 && cfg.coal_timeout != 0 && cycle - coal_oldest >= cfg.coal_timeout) begin
          fire = 1;
          timeout_irqs++;
        end
        if (fire) records_irqs++;
        if (coal_pending == 0 && rsp && !rsp_summary) coal_oldest = cycle;
        coal_pending += (rsp && !rsp_summary);
        if (fire || rsp_summary) coal_pending = 0;

        fire_prev = fire;
        summary_rsp_prev = rsp && rsp_summary;
        stt_prev = rsp && rsp_summary && tone_on(frames[rsp_index]);
        stt_frame_prev = rsp_index;
        error_rsp_prev = rsp && rsp_error;

        outstanding = data_seen - responses;
        if (outstanding > max_outstanding) max_outstanding = outstanding;

        // Take the elevation result in the cycle of its meta entry
        if ((dmle_res.valid && dmle_res.ready) !==
            (meta.valid && meta.ready && !meta.data[$bits(mrs_meta_t)-1]))
          fail("elevation result not taken with its meta entry");

        // Count the records the writer now owes
        if (meta.valid && meta.ready && !meta.data[$bits(mrs_meta_t)-1]) records_taken++;
        if (meta.valid && meta.ready && meta.data[$bits(mrs_meta_t)-1]) summary_owed = 1;
        if (ring_wr.req_valid && !req_valid_prev) begin
          if (!entry_is_summary[req_issued]) records_issued++;
          if (entry_is_summary[req_issued]) summary_owed = 0;
          req_issued++;
        end
        req_valid_prev = ring_wr.req_valid && !ring_wr.req_ready;
        data_valid_prev = ring_wr.data_valid && !ring_wr.data_ready;
        tail_prev = cfg.ring_tail;
      end
    end
  end

  // Drive the engine's readies and responses for the next cycle
  initial begin
    int unsigned req_pick;
    int unsigned data_pick;
    int unsigned tag_pick;
    process::self().srandom(stream_seed(7));
    forever begin
      if (drivers_idle) @(negedge drivers_idle);
      @(negedge clk);
      req_pick  = $urandom_range(99, 0);
      data_pick = $urandom_range(99, 0);
      tag_pick  = $urandom;
      if (rst_n) begin
        ring_wr.req_ready = req_pick < ready_pct;
        ring_wr.data_ready = data_pick < ready_pct;
        ring_wr.rsp_valid = 1'b0;
        ring_wr.rsp_error = 1'b0;
        ring_wr.rsp_tag = 4'(tag_pick);
        if (rsp_q.size() > 0 && rsp_q[0].due <= cycle + 1 && req_seen > responses) begin
          ring_wr.rsp_valid = 1'b1;
          ring_wr.rsp_error = rsp_q[0].error;
          void'(rsp_q.pop_front());
        end
      end else begin
        ring_wr.req_ready = 1'b0;
        ring_wr.data_ready = 1'b0;
        ring_wr.rsp_valid = 1'b0;
        ring_wr.rsp_error = 1'b0;
        ring_wr.rsp_tag = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  int frame_number = 0;

  // Cycles of 10 ns that the held step keeps records pending, past the range
  // of the 24-bit coalescing timer
  localparam longint HOLD_CYCLES = (longint'(1) << 24) + 64;

  // Drop every queued and offered result, as the reset of the units upstream does
  task automatic drop_results();
    meta_q.delete();
    bf_q.delete();
    dml1_q.delete();
    dml2_q.delete();
    dmle_q.delete();
    meta.valid = 1'b0;
    bf_res.valid = 1'b0;
    dml1_res.valid = 1'b0;
    dml2_res.valid = 1'b0;
    dmle_res.valid = 1'b0;
  endtask

  // Forget the entries that the writer owed when the reset came
  task automatic forget_entries();
    expected.delete();
    entry_is_summary.delete();
    req_issued = 0;
    records_taken = 0;
    records_issued = 0;
    summary_owed = 0;
    full_wait = 0;
    frames_started = frames_done;
  endtask

  // Wait for a condition of the reset step, and fail after a long time
  task automatic wait_reset_point(input int point, input int base);
    int waited = 0;
    bit reached = 0;
    while (!reached && waited < 100000) begin
      @(negedge clk);
      #3;
      waited++;
      case (point)
        0: reached = (data_seen - base >= 8) && (data_seen > responses) && (meta_q.size() > 0);
        1: reached = waited >= 2;
        default: reached = (expected.size() == 0) && (data_seen > responses);
      endcase
    end
    if (!reached) fail($sformatf("reset point %0d not reached", point));
  endtask

  // A step that asks for aborted frames gets at least one, in its last frame
  task automatic run_frames(input int count, input int max_dets, input int pct_aborted,
                            input int min_dets = 0);
    bit any_aborted = 0;
    for (int i = 0; i < count; i++) begin
      string start_state;
      int unsigned abort_pick;
      int unsigned dets;
      bit aborted;
      frame_t f;
      start_state = process::self().get_randstate();
      abort_pick = $urandom_range(99, 0);
      dets = $urandom_range(max_dets, min_dets);
      aborted = abort_pick < pct_aborted;
      if (pct_aborted > 0 && i == count - 1 && !any_aborted) aborted = 1;
      any_aborted |= aborted;
      f = make_frame(frame_number, aborted ? 0 : int'(dets), aborted);
      check_draws(start_state, FRAME_DRAWS + DET_DRAWS * f.dets.size(), frame_number);
      run_frame(f);
      frame_number++;
    end
  endtask

  // A frame with the tone on, whose tone cell and expected cube signatures
  // are set, and whose records signature is expected once its records are in
  function automatic frame_t tone_frame(input int number, input bit generated, input bit aborted);
    frame_t f;
    f = make_frame(number, 0, aborted);
    f.ddm = 0;
    f.vel = 0;
    f.vel_no_map = 0;
    f.generated = generated;
    f.tone_add = !generated;
    f.check_cell = 1;
    f.check_range = 8'd40;
    f.check_doppler = 7'd100;
    f.check_snr = 9'd160;
    f.check_az = 8'd128;
    f.check_az_tol = 8'd3;
    f.sig_enable = 3'b111;
    f.sig_expected[0] = f.rc_sig;
    f.sig_expected[1] = f.dc_sig;
    return f;
  endfunction

  function automatic frame_t tone_ready(input frame_t f);
    f.total = f.dets.size() + f.drops;
    f.sig_expected[2] = records_signature(f);
    return f;
  endfunction

  // A detection at the tone cell, off the expected azimuth and SNR by the offsets
  function automatic det_t cell_det(input frame_t f, input int az_offset, input int snr_offset);
    det_t d;
    d = random_det(0, f.sub_bands);
    d.range_bin = f.check_range;
    d.doppler = f.check_doppler;
    d.read_error = 0;
    d.format_error = 0;
    d.requested = 0;
    d.capped = 0;
    d.index = 8'(int'(f.check_az) + az_offset);
    d.beam_snr = 9'(int'(f.check_snr) + snr_offset);
    return d;
  endfunction

  // Detections that miss the check by one condition each
  task automatic push_near_misses(inout frame_t f);
    det_t d;
    d = cell_det(f, 0, 0);
    d.range_bin = f.check_range + 8'd1;
    f.dets.push_back(d);
    d = cell_det(f, 0, 0);
    d.doppler = f.check_doppler - 7'd1;
    f.dets.push_back(d);
    d = cell_det(f, 0, 0);
    d.read_error = 1;
    f.dets.push_back(d);
    d = cell_det(f, 0, 0);
    d.read_error = 1;
    d.format_error = 1;
    f.dets.push_back(d);
    f.dets.push_back(cell_det(f, 0, -1));
    f.dets.push_back(cell_det(f, int'(f.check_az_tol) + 1, 0));
    f.dets.push_back(cell_det(f, -int'(f.check_az_tol) - 1, 0));
  endtask

  task automatic run_tone_frame(input frame_t f);
    run_frame(tone_ready(f));
    frame_number++;
  endtask

  // Frames with the tone on: the generated flag, the records signature, and
  // every outcome of the signature compares and the tone-cell check
  task automatic self_test_steps();
    frame_t f;
    det_t   d;

    $display("-- self-test: a generated frame whose checks all pass");
    f = tone_frame(frame_number, 1, 0);
    repeat (10) f.dets.push_back(random_det(0, f.sub_bands));
    f.dets.insert(4, cell_det(f, 0, 0));
    run_tone_frame(f);

    $display("-- self-test: failed signature compares, and the cell passed at its limits");
    f = tone_frame(frame_number, 0, 0);
    repeat (6) f.dets.push_back(random_det(0, f.sub_bands));
    f.dets.push_back(cell_det(f, int'(f.check_az_tol), 0));
    f.sig_enable = 3'b101;
    f = tone_ready(f);
    f.sig_expected[2] ^= 32'h0001_0000;
    run_frame(f);
    frame_number++;
    f = tone_frame(frame_number, 1, 0);
    f.dets.push_back(cell_det(f, -int'(f.check_az_tol), 0));
    repeat (6) f.dets.push_back(random_det(0, f.sub_bands));
    f.sig_expected[0] ^= 32'h8000_0000;
    f.sig_expected[1] ^= 32'h0000_0001;
    run_tone_frame(f);

    $display("-- self-test: records that miss the tone cell, without and with a dropped tone cell");
    f = tone_frame(frame_number, 1, 0);
    push_near_misses(f);
    run_tone_frame(f);
    f = tone_frame(frame_number, 0, 0);
    push_near_misses(f);
    f.tone_dropped = 1;
    run_tone_frame(f);

    $display("-- self-test: a passing record wins over a dropped tone cell");
    f = tone_frame(frame_number, 1, 0);
    push_near_misses(f);
    f.dets.push_back(cell_det(f, 1, 3));
    f.tone_dropped = 1;
    run_tone_frame(f);

    $display("-- self-test: a two-target record at the cell is judged by its first index");
    f = tone_frame(frame_number, 0, 0);
    d = cell_det(f, 40, 0);
    d.requested = 1;
    d.two = 1;
    d.index_a = f.check_az;
    f.dets.push_back(d);
    run_tone_frame(f);
    f = tone_frame(frame_number, 0, 0);
    d = cell_det(f, 0, 0);
    d.requested = 1;
    d.two = 1;
    d.index_a = f.check_az + 8'd40;
    f.dets.push_back(d);
    run_tone_frame(f);

    $display("-- self-test: azimuth limits near 0 and 255 without wrapping");
    for (int k = 0; k < 4; k++) begin
      f = tone_frame(frame_number, k[0], 0);
      f.check_az = (k < 2) ? 8'd3 : 8'd250;
      f.check_az_tol = 8'd10;
      d = cell_det(f, 0, 0);
      d.index = (k < 2) ? 8'd250 : 8'd5;
      f.dets.push_back(d);
      if (k[0]) begin
        d = cell_det(f, 0, 0);
        d.index = (k < 2) ? 8'd0 : 8'd255;
        f.dets.push_back(d);
      end
      run_tone_frame(f);
    end

    $display("-- self-test: aborted frames");
    f = tone_frame(frame_number, 1, 1);
    run_tone_frame(f);
    f = tone_frame(frame_number, 0, 1);
    f.dets.push_back(cell_det(f, 0, 0));
    f.sig_enable = 3'b010;
    run_tone_frame(f);
    f = tone_frame(frame_number, 1, 0);
    f.fstat.aborted = 1;
    f.sig_enable = 3'b100;
    run_tone_frame(f);

    $display("-- self-test: checks off with the tone on, and a frame with the tone off");
    f = tone_frame(frame_number, 0, 0);
    f.check_cell = 0;
    f.sig_enable = 3'b000;
    f.dets.push_back(cell_det(f, 0, 0));
    f.dets.push_back(random_det(0, f.sub_bands));
    run_tone_frame(f);
    f = tone_frame(frame_number, 0, 0);
    f.tone_add = 0;
    f.dets.push_back(cell_det(f, 0, 0));
    f = tone_ready(f);
    f.sig_expected[0] ^= 32'h1;
    run_frame(f);
    frame_number++;

    $display("-- self-test: a generated frame without records");
    f = tone_frame(frame_number, 1, 0);
    run_tone_frame(f);

    $display("-- self-test: random settings, outcomes and backpressure");
    for (int n = 0; n < 16; n++) begin
      int unsigned pick;
      int unsigned count;
      int unsigned place;
      int unsigned az_pick;
      int unsigned snr_pick;
      int unsigned flip_bit;
      pick = $urandom;
      count = $urandom_range(20, 0);
      place = $urandom_range(count, 0);
      az_pick = $urandom_range(8, 0);
      snr_pick = $urandom_range(5, 0);
      flip_bit = $urandom_range(31, 0);
      f = tone_frame(frame_number, pick[0], pick[3:1] == 0);
      f.tone_add = !f.generated && (pick[4] || pick[5]);
      f.check_cell = pick[6] || pick[7];
      f.sig_enable = pick[10:8];
      f.tone_dropped = pick[11];
      f.check_az_tol = 8'(pick[14:12]);
      if (!f.aborted) begin
        repeat (count) f.dets.push_back(random_det(0, f.sub_bands));
        if (pick[15]) f.dets.insert(place, cell_det(f, int'(az_pick) - 4, int'(snr_pick) - 1));
      end
      f = tone_ready(f);
      for (int i = 0; i < 3; i++) begin
        if (pick[16+i]) f.sig_expected[i] ^= 32'h1 << flip_bit;
      end
      run_frame(f);
      frame_number++;
    end
  endtask

  task automatic wait_drained();
    int waited = 0;
    while ((expected.size() > 0 || data_seen != responses) && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 100000) fail("ring writes did not drain");
  endtask

  initial begin
    int seed = 1;
    int irqs_before;
    longint start_cycle;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(stream_seed(0));
    $display("tb_pcw: seed %0d", seed);
    if (!crc_reference_ok()) fail("CRC reference does not give the check value");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("-- records and summaries with backpressure on every port");
    run_frames(12, 12, 15);

    $display("-- write errors and failed-write counts");
    error_pct = 40;
    run_frames(8, 20, 0);
    error_pct = 10;

    $display("-- ring full stall and resume");
    cfg.ring_size_log = 5'd4;
    pauses_wanted = 1;

    // Take 20 records or more in each frame, so that the first frame alone
    // fills the 16 entries during a pause whatever the seed
    run_frames(3, 40, 0, 20);
    while (pauses_wanted) @(negedge clk);
    if (full_cycles == 0) fail("the ring never filled");

    $display("-- coalescing by count");
    cfg.coal_count   = 16'd5;
    cfg.coal_timeout = '0;
    run_frames(4, 30, 0);
    cfg.coal_count = 16'd0;
    run_frames(2, 10, 0);

    $display("-- coalescing by timeout");
    irqs_before = timeout_irqs;
    cfg.coal_count = 16'd1000;
    cfg.coal_timeout = 24'd40;
    gap_pct = 90;
    run_frames(4, 20, 0);
    cfg.coal_count   = 16'd4;
    cfg.coal_timeout = 24'd15;
    run_frames(4, 20, 0);
    gap_pct = 50;
    if (timeout_irqs == irqs_before) fail("no RECORDS interrupt from the timeout");

    // Run the held step with seed 1 only, because it takes 2^24 cycles
    if (seed == 1) begin
      string  start_state;
      frame_t f;
      int     waited;
      $display("-- records pending past the timer's range, then the longest timeout");
      cfg.coal_count   = 16'hFFFF;
      cfg.coal_timeout = '0;
      irqs_before = records_irqs;
      start_state = process::self().get_randstate();
      f = make_frame(frame_number, 6, 0);
      check_draws(start_state, MAKE_DRAWS + DET_DRAWS * f.dets.size(), frame_number);
      start_frame(f);

      // Wait for every record's response, with the summary still owed
      waited = 0;
      while ((expected.size() > 1 || data_seen != responses) && waited < 100000) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 100000) fail("records of the held frame not answered");

      // Hold them pending with the timeout off and the count out of reach.
      // The drivers idle from a rising edge to a rising edge, so that every
      // one of them stops and resumes at the same point of its loop.
      start_cycle = cycle;
      @(posedge clk);
      drivers_idle = 1;
      #(HOLD_CYCLES * 10);
      drivers_idle = 0;
      @(negedge clk);
      $display("   %0d records pending for %0d cycles, %0d RECORDS interrupts",
               coal_pending, cycle - start_cycle, records_irqs - irqs_before);
      if (coal_pending != f.dets.size()) fail("held records not pending");
      if (cycle - start_cycle < HOLD_CYCLES) fail("hold shorter than the timer's range");
      if (records_irqs != irqs_before) fail("RECORDS interrupt while the timeout is off");

      // Check that records older than any timeout fire once one is set
      cfg.coal_timeout = 24'hFF_FFFF;
      repeat (4) @(negedge clk);
      if (records_irqs != irqs_before + 1) fail("no RECORDS interrupt from the longest timeout");
      cfg.coal_timeout = '0;
      finish_frame(f);
      frame_number++;
    end

    $display("-- format errors from the records and from the frame status");
    for (int i = 0; i < 4; i++) begin
      frame_t f;
      f = make_frame(frame_number, 6, 0);
      f.fstat.format_error = (i == 1 || i == 3);
      foreach (f.dets[k]) begin
        f.dets[k].read_error   = (i >= 2 && k == 3) || (k == 5);
        f.dets[k].format_error = (i >= 2 && k == 3);
      end
      run_frame(f);
      frame_number++;
    end

    $display("-- DDM records over every rotation, exponent and folded-bin edge");
    for (int sub_bands = DDM_M_MIN; sub_bands <= N_TX_MAX; sub_bands++) begin
      frame_t f;
      int     edge_bins[5] = '{0, 63, 64, 127, -1};
      int     k = 0;
      bit     full_min = 0;
      bit     full_max = 0;
      f = make_frame(frame_number, 0, 0);
      f.ddm = 1;
      f.sub_bands = sub_bands;
      for (int rotation = 0; rotation < sub_bands; rotation++) begin
        foreach (edge_bins[b]) begin
          det_t d;
          d = random_det(1, sub_bands);
          d.read_error = 0;
          d.format_error = 0;
          if (edge_bins[b] >= 0) d.doppler = 7'(edge_bins[b]);
          d = set_ddm(d, 1, sub_bands, rotation, (k % 23) - 16, (k % 3) == 1);
          full_min |= (d.doppler_full == 12'(-64 * sub_bands));
          full_max |= (d.doppler_full == 12'(64 * sub_bands - 1));
          f.dets.push_back(d);
          k++;
        end
      end
      // Failed snapshots with a negative and a positive folded bin
      for (int b = 0; b < 2; b++) begin
        det_t d;
        d = random_det(1, sub_bands);
        d.read_error = 1;
        d.format_error = (b == 1);
        d.doppler = b ? 7'd100 : 7'd27;
        d = set_ddm(d, 1, sub_bands, 0, 0, 0);
        f.dets.push_back(d);
      end
      if (!full_min || !full_max) fail($sformatf("M = %0d: full index ends not reached", sub_bands));
      f.total = f.dets.size() + f.drops;
      run_frame(f);
      frame_number++;
    end

    $display("-- aborted DDM frame");
    begin
      frame_t f;
      f = make_frame(frame_number, 0, 1);
      f.ddm = 1;
      run_frame(f);
      frame_number++;
    end

    $display("-- elevation DML results: one target, edges, pairs and skipped detections");
    for (int dmle = 1; dmle >= 0; dmle--) begin
      frame_t f;
      f = make_frame(frame_number, 0, 0);
      f.ddm = 0;
      f.dmle = dmle;
      for (int k = 0; k < 12; k++) begin
        det_t d;
        d = random_det(0, f.sub_bands);
        d.read_error = (k >= 10);
        d.format_error = (k == 11);
        case (k)
          0: d = set_dmle(d, 5, 0, N_EL_STEER - 2, 8'd0, 0);
          1: d = set_dmle(d, 5, 31, 31, 8'd0, 0);
          2: d = set_dmle(d, 9, 40, 10, 8'd0, 0);
          3: d = set_dmle(d, 0, 0, 0, 8'h80, 0);
          4: d = set_dmle(d, 3, N_EL_STEER - 3, 0, 8'h7F, 0);
          5: d = set_dmle(d, 1, 30, 0, 8'h00, 0);
          6: d = set_dmle(d, 4, 17, 0, 8'h55, 0);
          7: d = set_dmle(d, 4, 17, 0, 8'h55, 1);
          8: d = set_dmle(d, 2, 45, 0, 8'hC3, 0);
          default: d = set_dmle(d, 7, 3, 50, 8'h11, 0);
        endcase
        f.dets.push_back(d);
      end
      f.total = f.dets.size() + f.drops;
      run_frame(f);
      frame_number++;
    end
    begin
      frame_t f;
      f = make_frame(frame_number, 0, 1);
      f.dmle = 1;
      run_frame(f);
      frame_number++;
    end

    $display("-- stalls on the elevation results alone");
    pct_dmle = 100;
    gap_pct = 0;
    dmle_gap_pct = 90;
    run_frames(6, 24, 0, 8);

    $display("-- elevation results always offered, the other results stalled");
    gap_pct = 80;
    dmle_gap_pct = 0;
    run_frames(4, 24, 0, 8);
    gap_pct = 50;
    dmle_gap_pct = -1;

    $display("-- velocity disambiguation records: resolved, weak, unresolved and the index ends");
    for (int vel = 1; vel >= 0; vel--) begin
      frame_t f;
      int     doppler_bins[14] = '{64, 63, 0, 127, 64, 63, 1, 100, 27, 5, 90, 64, 63, 40};
      int     wraps[14]        = '{-15, 15, 0, 1, 15, -15, -1, -7, 3, 0, 0, 0, 0, 0};
      f = make_frame(frame_number, 0, 0);
      f.ddm = 0;
      f.vel = vel;
      f.vel_k_max = 15;
      f.vel_no_map = 0;
      foreach (doppler_bins[k]) begin
        det_t d;
        d = random_det(0, f.sub_bands);
        d.doppler = 7'(doppler_bins[k]);
        d.read_error = (k == 7 || k == 8 || k == 10);
        d.format_error = (k == 8);
        d = set_vel(d, f.vel, 0, (k < 9) ? 0 : (k < 11) ? 6 : 8, wraps[k]);
        f.dets.push_back(d);
      end
      f.total = f.dets.size() + f.drops;
      run_frame(f);
      frame_number++;
    end

    $display("-- velocity disambiguation without a usable kept map");
    for (int aborted = 0; aborted < 2; aborted++) begin
      frame_t f;
      f = make_frame(frame_number, 0, aborted);
      f.ddm = 0;
      f.vel = 1;
      f.vel_k_max = 15;
      f.vel_no_map = 1;
      if (!aborted) begin
        for (int k = 0; k < 8; k++) begin
          det_t d;
          d = random_det(0, f.sub_bands, 1, 15, 1);
          d.read_error = (k == 3);
          d.format_error = 0;
          f.dets.push_back(d);
        end
      end
      f.total = f.dets.size() + f.drops;
      run_frame(f);
      frame_number++;
    end

    $display("-- velocity disambiguation on with every record resolved, and K of 1");
    begin
      frame_t f;
      f = make_frame(frame_number, 0, 0);
      f.ddm = 0;
      f.vel = 1;
      f.vel_k_max = 1;
      f.vel_no_map = 0;
      for (int k = 0; k < 30; k++) begin
        det_t d;
        d = random_det(0, f.sub_bands);
        d = set_vel(d, 1, 0, 0, k % 3 - 1);
        f.dets.push_back(d);
      end
      f.total = f.dets.size() + f.drops;
      run_frame(f);
      frame_number++;
    end

    $display("-- velocity disambiguation on and off in random frames");
    pct_vel = 50;
    run_frames(10, 16, 20);

    self_test_steps();

    $display("-- TDM and DDM frames mixed, with aborts, read errors and backpressure");
    pct_ddm = 50;
    pct_dmle = 50;
    pct_vel = 40;
    pct_read_error = 20;
    run_frames(12, 16, 20);
    pct_read_error = 10;
    pct_vel = 0;

    $display("-- reset with ring writes in flight, then a frame from the first cycle after it");
    latency_min = 20;
    latency_max = 40;
    gap_pct = 20;
    for (int point = 0; point < 3; point++) begin
      frame_t f;
      frame_t next;
      int     base;
      int     hold;
      int     gap_saved;
      f = make_frame(frame_number, 40, 0);
      base = data_seen;
      start_frame(f);
      if (point == 2) queue_end(f);
      wait_reset_point(point, base);
      $display("   reset at point %0d: %0d entries written, %0d writes outstanding, %0d results queued",
               point, data_seen - base, data_seen - responses, meta_q.size());

      // Enter reset with the results still offered
      @(negedge clk);
      #1;
      offer_in_reset = 1;
      rst_n = 1'b0;
      forget_entries();
      hold = $urandom_range(5, 2);
      repeat (hold) @(posedge clk);

      // Leave reset after a rising edge, so that the next falling edge starts
      // the frame and offers its results in the first cycle after the reset
      #1;
      rst_n = 1'b1;
      offer_in_reset = 0;
      drop_results();
      frame_number = 0;
      next = make_frame(frame_number, 10, 0);
      gap_saved = gap_pct;
      gap_pct = 0;
      start_frame(next, 1);
      gap_pct = gap_saved;
      finish_frame(next);
      frame_number++;
    end
    if (offered_in_reset == 0) fail("no result was offered in reset");
    if (starts_after_reset != 3) fail("frames not started with results in the first cycle after reset");
    pct_ddm = 0;
    pct_dmle = 30;
    gap_pct = 50;
    latency_min = 1;
    latency_max = 20;

    $display("-- pipelined writes");
    cfg.coal_count = 16'd1;
    cfg.coal_timeout = '0;
    cfg.ring_size_log = 5'd10;
    ready_pct = 100;
    gap_pct = 0;
    latency_min = 60;
    latency_max = 60;
    consume_pct = 100;
    error_pct = 0;
    max_outstanding = 0;
    start_cycle = cycle;
    run_frames(1, 0, 0);
    begin
      frame_t f;
      f = make_frame(frame_number, 200, 0);
      start_cycle = cycle;
      run_frame(f);
      frame_number++;
    end
    $display("   200 records in %0d cycles, up to %0d writes outstanding", cycle - start_cycle,
             max_outstanding);
    if (max_outstanding < 16) fail("writes are not pipelined");
    if (cycle - start_cycle > 2 * 200 + 200) fail("record rate below one per two cycles");

    wait_drained();
    if (dmle_q.size() != 0 || dmle_res.valid)
      fail($sformatf("%0d elevation results left after the last frame", dmle_q.size()));
    $display(
      "frames %0d, entries %0d, RECORDS interrupts %0d (%0d by timeout), ring-full cycles %0d",
      frame_number, data_seen, records_irqs, timeout_irqs, full_cycles);
    $display(
      "coverage: pairs %0d, edges %0d, read errors %0d, capped %0d, aborted frames %0d, summaries with failed writes %0d, with drops %0d",
      cov_pairs, cov_edges, cov_read_errors, cov_capped, cov_aborted, cov_failed, cov_drops);
    $display(
      "coverage: format error records %0d, summaries flagged by records %0d, by the frame status %0d",
      cov_format_records, cov_format_from_records, cov_format_from_fstat);
    $display(
      "coverage: DDM records %0d, weak %0d, negative full index %0d, negative exponent %0d, failed %0d",
      cov_ddm_records, cov_weak, cov_negative_full, cov_negative_exp, cov_ddm_failed);
    $display(
      "coverage: DDM summaries %0d (%0d aborted), TDM summaries %0d, result cycles offered in reset %0d",
      cov_ddm_summaries, cov_ddm_aborted, cov_tdm_summaries, offered_in_reset);
    $display(
      "coverage: elevation one target %0d, edges %0d, pairs %0d, skipped %0d, summaries with the flag %0d, with pairs %0d",
      cov_el_singles, cov_el_edges, cov_el_pairs, cov_el_skipped, cov_el_summaries,
      cov_el_pair_summaries);
    $display(
      "coverage: velocity resolved %0d, weak %0d, unresolved %0d, failed and kept %0d, index ends %0d and %0d",
      cov_vel_resolved, cov_vel_weak, cov_vel_unresolved, cov_vel_failed_kept, cov_vel_full_min,
      cov_vel_full_max);
    $display(
      "coverage: velocity summaries %0d, without a kept map %0d, aborted %0d, with resolved records %0d",
      cov_vel_summaries, cov_vel_no_map, cov_vel_aborted, cov_vel_counted);
    $display("coverage: self-test events %0d, with a failed check %0d, generated records %0d",
             stt_events, cov_stt_failed, cov_generated_records);
    $display(
      "coverage: signature outcomes off, passed, failed, not made: RC %0d %0d %0d %0d, DC %0d %0d %0d %0d, records %0d %0d %0d %0d",
      cov_stt_sig[0][0], cov_stt_sig[0][1], cov_stt_sig[0][2], cov_stt_sig[0][3],
      cov_stt_sig[1][0], cov_stt_sig[1][1], cov_stt_sig[1][2], cov_stt_sig[1][3],
      cov_stt_sig[2][0], cov_stt_sig[2][1], cov_stt_sig[2][2], cov_stt_sig[2][3]);
    $display(
      "coverage: cell outcomes off %0d, passed %0d, failed %0d, aborted %0d, dropped %0d",
      cov_stt_cell[0], cov_stt_cell[1], cov_stt_cell[2], cov_stt_cell[3], cov_stt_cell[4]);
    foreach (cov_stt_sig[i, k]) begin
      if (cov_stt_sig[i][k] == 0) fail($sformatf("signature %0d: outcome %0d not reached", i, k));
    end
    foreach (cov_stt_cell[k]) begin
      if (cov_stt_cell[k] == 0) fail($sformatf("cell check: outcome %0d not reached", k));
    end
    if (cov_stt_failed == 0 || cov_generated_records == 0) fail("a self-test case was not reached");
    if (cov_pairs == 0 || cov_edges == 0 || cov_read_errors == 0 || cov_capped == 0 ||
        cov_aborted == 0 || cov_failed == 0 || cov_drops == 0 || cov_format_records == 0 ||
        cov_format_from_records == 0 || cov_format_from_fstat == 0 || cov_ddm_records == 0 ||
        cov_weak == 0 || cov_negative_full == 0 || cov_negative_exp == 0 || cov_ddm_failed == 0 ||
        cov_ddm_summaries == 0 || cov_ddm_aborted == 0 || cov_tdm_summaries == 0 ||
        cov_el_singles == 0 || cov_el_edges == 0 || cov_el_pairs == 0 || cov_el_skipped == 0 ||
        cov_el_summaries == 0 || cov_el_pair_summaries == 0 || cov_vel_resolved == 0 ||
        cov_vel_weak == 0 || cov_vel_unresolved == 0 || cov_vel_failed_kept == 0 ||
        cov_vel_full_min == 0 || cov_vel_full_max == 0 || cov_vel_summaries == 0 ||
        cov_vel_no_map == 0 || cov_vel_aborted == 0 || cov_vel_counted == 0) begin
      fail("a required case was not reached");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: tb_pcw");
    $finish;
  end

  // The held step adds its cycles of 10 ns to the usual limit
  initial begin
    #100ms;
    #(HOLD_CYCLES * 10);
    $display("FAIL: timeout");
    $fatal(1);
  end

endmodule
