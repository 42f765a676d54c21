// CFAR threshold, local maximum, noise and SNR

module mrs_cfar_detect
  import mrs_pkg::*;
#(
  localparam int unsigned NEIGHBOURS = 8,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned LIN_W = 42,
  localparam int unsigned SUM_W = 47,
  localparam int unsigned SCALE_W = 16,
  localparam int unsigned PROD_W = SUM_W + SCALE_W,
  localparam int unsigned SIGNIFICAND_W = NCI_MANT_W + 1,
  localparam int unsigned SHIFT_W = NCI_EXP_W,
  localparam int unsigned CELL_W = SIGNIFICAND_W + COUNT_W - 1,
  localparam int unsigned LOG_W = 10,
  localparam int unsigned MEAN_W = PROD_W - SCALE_W,
  localparam int unsigned POS_W = 6,
  localparam int unsigned MUL_LATENCY = 4,
  localparam int unsigned FRACTION_SHIFT = 8
) (
  input logic clk,
  input logic rst_n,

  // Settings
  input logic               os_mode,
  input logic [SCALE_W-1:0] scale,

  // Window, from the window register
  input logic                  in_eval,
  input logic                  in_last,
  input logic [   RANGE_W-1:0] in_row,
  input logic [ DOPPLER_W-1:0] in_col,
  input logic [     NCI_W-1:0] cell_entry,
  input logic [     NCI_W-1:0] neighbour       [NEIGHBOURS],
  input logic [NEIGHBOURS-1:0] neighbour_used,
  input logic [NEIGHBOURS-1:0] neighbour_strict,

  // Estimates, three cycles after the window
  input logic [  SUM_W-1:0] train_sum,
  input logic [COUNT_W-1:0] train_count,
  input logic [  NCI_W-1:0] order_stat,

  // Result
  output logic     out_last,
  output logic     out_hit,
  output mrs_det_t out_det,

  // Own map entry of the detection
  output logic [NCI_W-1:0] out_entry
);

  // Tags carried beside the arithmetic
  typedef struct packed {
    logic [RANGE_W-1:0]   row;
    logic [DOPPLER_W-1:0] col;
    logic [NCI_W-1:0]     entry;
    logic                 peak;
  } tag_t;

  typedef struct packed {
    tag_t               tag;
    logic [NCI_W-1:0]   order_stat;
    logic [LOG_W-1:0]   cell_log;
    logic [SHIFT_W-1:0] cell_shift;
    logic [CELL_W-1:0]  cell_scaled;
  } late_t;

  localparam int unsigned EARLY = 3;
  localparam int unsigned LATE = MUL_LATENCY;
  localparam int unsigned DEPTH = EARLY + LATE + 4;

  // round(65536 / n); n is never below two
  function automatic logic [SCALE_W-1:0] reciprocal(logic [COUNT_W-1:0] n);
    logic [SCALE_W-1:0] value;
    case (n)
      6'd2:    value = 16'd32768;
      6'd3:    value = 16'd21845;
      6'd4:    value = 16'd16384;
      6'd5:    value = 16'd13107;
      6'd6:    value = 16'd10923;
      6'd7:    value = 16'd9362;
      6'd8:    value = 16'd8192;
      6'd9:    value = 16'd7282;
      6'd10:   value = 16'd6554;
      6'd11:   value = 16'd5958;
      6'd12:   value = 16'd5461;
      6'd13:   value = 16'd5041;
      6'd14:   value = 16'd4681;
      6'd15:   value = 16'd4369;
      6'd16:   value = 16'd4096;
      6'd17:   value = 16'd3855;
      6'd18:   value = 16'd3641;
      6'd19:   value = 16'd3449;
      6'd20:   value = 16'd3277;
      6'd21:   value = 16'd3121;
      6'd22:   value = 16'd2979;
      6'd23:   value = 16'd2849;
      6'd24:   value = 16'd2731;
      6'd25:   value = 16'd2621;
      6'd26:   value = 16'd2521;
      6'd27:   value = 16'd2427;
      6'd28:   value = 16'd2341;
      6'd29:   value = 16'd2260;
      6'd30:   value = 16'd2185;
      6'd31:   value = 16'd2114;
      6'd32:   value = 16'd2048;
      default: value = 16'd0;
    endcase
    return value;
  endfunction

  logic  [  DEPTH-1:0] eval_q;
  logic  [  DEPTH-1:0] last_q;
  tag_t                early_q              [EARLY];
  logic                peak;
  late_t               select_q;
  logic  [  SUM_W-1:0] base;
  logic  [SCALE_W-1:0] recip;
  logic  [COUNT_W-1:0] count_q;
  logic  [SIGNIFICAND_W-1:0] stat_sig;
  logic  [SHIFT_W-1:0] stat_shift;
  logic  [  LIN_W-1:0] stat_power;
  logic  [SIGNIFICAND_W-1:0] cell_sig;
  logic  [SHIFT_W-1:0] cell_shift;
  logic  [  LOG_W-1:0] cell_log;
  late_t               late_q               [ LATE];
  logic  [ PROD_W-1:0] threshold;
  logic  [ PROD_W-1:0] mean_wide;
  logic                unused_mean_fraction;
  logic  [ PROD_W-1:0] scaled;
  logic  [ PROD_W-1:0] scaled_q;
  logic  [ MEAN_W-1:0] mean_q;
  logic  [  POS_W-1:0] mean_pos;
  logic  [  POS_W-1:0] mean_pos_q;
  tag_t                shift_tag_q;
  logic  [  NCI_W-1:0] shift_stat_q;
  logic  [  LOG_W-1:0] shift_log_q;
  logic  [ CELL_W-1:0] shift_scaled_q;
  logic  [  NCI_W-1:0] noise_ca;
  logic  [  NCI_W-1:0] noise_q;
  logic                pass_q;
  tag_t                noise_tag_q;
  logic  [  LOG_W-1:0] noise_cell_log_q;
  logic  [  LOG_W-1:0] noise_log;
  logic  [  LOG_W-1:0] noise_log_q;
  tag_t                log_tag_q;
  logic  [  LOG_W-1:0] log_cell_log_q;
  logic                pass_log_q;
  logic  [  NCI_W-1:0] noise_log_entry_q;
  logic  [    LOG_W:0] snr_diff;

  // Local maximum over the 3 x 3 neighbourhood
  always_comb begin
    peak = 1'b1;
    for (int i = 0; i < NEIGHBOURS; i++) begin
      if (neighbour_used[i]) begin
        if (neighbour_strict[i]) begin
          peak = peak && (cell_entry > neighbour[i]);
        end else begin
          peak = peak && (cell_entry >= neighbour[i]);
        end
      end
    end
  end

  // Cell flags through the whole pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_q <= '0;
      last_q <= '0;
    end else begin
      eval_q <= {eval_q[DEPTH-2:0], in_eval};
      last_q <= {last_q[DEPTH-2:0], in_last};
    end
  end

  // Hold the cell until the estimates arrive
  always_ff @(posedge clk) begin
    early_q[0].row   <= in_row;
    early_q[0].col   <= in_col;
    early_q[0].entry <= cell_entry;
    early_q[0].peak  <= peak;
    for (int i = 1; i < EARLY; i++) begin
      early_q[i] <= early_q[i-1];
    end
  end

  // Pick the estimate of the mode
  mrs_cfar_decode u_stat_decode (
    .entry      (order_stat),
    .significand(stat_sig),
    .shift      (stat_shift)
  );

  mrs_cfar_decode u_cell_decode (
    .entry      (early_q[EARLY-1].entry),
    .significand(cell_sig),
    .shift      (cell_shift)
  );

  assign stat_power = LIN_W'(stat_sig) << stat_shift;

  // Log of the cell, 16 for each place of shift above that of the significand
  localparam int unsigned LOG_FRAC_W = 4;
  localparam int unsigned SIG_LOG_W = $clog2(SIGNIFICAND_W) + LOG_FRAC_W + 1;

  logic [SIG_LOG_W-1:0] cell_sig_log;

  mrs_log2 #(
    .IN_W(SIGNIFICAND_W)
  ) u_cell_log (
    .value(cell_sig),
    .log2 (cell_sig_log)
  );

  assign cell_log = LOG_W'(cell_sig_log) + LOG_W'({cell_shift, LOG_FRAC_W'(0)});

  // Feed the multipliers unregistered, because they register their operands
  // themselves in this stage, next to their arrays
  assign base  = os_mode ? SUM_W'(stat_power) : train_sum;
  assign recip = reciprocal(train_count);

  always_ff @(posedge clk) begin
    count_q              <= os_mode ? COUNT_W'(1) : train_count;
    select_q.tag         <= early_q[EARLY-1];
    select_q.order_stat  <= order_stat;
    select_q.cell_log    <= cell_log;
    select_q.cell_shift  <= cell_shift;
    select_q.cell_scaled <= CELL_W'(cell_sig);
  end

  // Threshold and mean products
  mrs_cfar_mul u_threshold (
    .clk    (clk),
    .a      (base),
    .b      (scale),
    .product(threshold)
  );

  mrs_cfar_mul u_mean (
    .clk    (clk),
    .a      (base),
    .b      (recip),
    .product(mean_wide)
  );

  // Cell times n beside the products
  always_ff @(posedge clk) begin
    late_q[0].tag         <= select_q.tag;
    late_q[0].order_stat  <= select_q.order_stat;
    late_q[0].cell_log    <= select_q.cell_log;
    late_q[0].cell_shift  <= select_q.cell_shift;
    late_q[0].cell_scaled <= CELL_W'(select_q.cell_scaled[SIGNIFICAND_W-1:0] * count_q);
    for (int i = 1; i < LATE; i++) begin
      late_q[i] <= late_q[i-1];
    end
  end

  // Bring the threshold to the scale of the cell, find the mean's leading one
  assign scaled = threshold >> (PROD_W'(late_q[LATE-1].cell_shift) + PROD_W'(FRACTION_SHIFT));

  // The fraction bits of the mean are dropped by the floor
  assign unused_mean_fraction = ^mean_wide[SCALE_W-1:0];

  // Halve the search window six times; bit 0 never decides
  always_comb begin
    logic [63:1] window64;
    logic [31:1] window32;
    logic [15:1] window16;
    logic [ 7:1] window8;
    logic [ 3:1] window4;
    window64    = 63'(mean_wide[PROD_W-1:SCALE_W+1]);
    mean_pos[5] = |window64[63:32];
    window32    = mean_pos[5] ? window64[63:33] : window64[31:1];
    mean_pos[4] = |window32[31:16];
    window16    = mean_pos[4] ? window32[31:17] : window32[15:1];
    mean_pos[3] = |window16[15:8];
    window8     = mean_pos[3] ? window16[15:9] : window16[7:1];
    mean_pos[2] = |window8[7:4];
    window4     = mean_pos[2] ? window8[7:5] : window8[3:1];
    mean_pos[1] = |window4[3:2];
    mean_pos[0] = mean_pos[1] ? window4[3] : window4[1];
  end

  always_ff @(posedge clk) begin
    scaled_q       <= scaled;
    mean_q         <= mean_wide[PROD_W-1:SCALE_W];
    mean_pos_q     <= mean_pos;
    shift_tag_q    <= late_q[LATE-1].tag;
    shift_stat_q   <= late_q[LATE-1].order_stat;
    shift_log_q    <= late_q[LATE-1].cell_log;
    shift_scaled_q <= late_q[LATE-1].cell_scaled;
  end

  // Threshold test and the noise entry
  always_comb begin
    logic [NCI_MANT_W-1:0] aligned;
    aligned = NCI_MANT_W'(mean_q >> (mean_pos_q - POS_W'(NCI_MANT_W)));
    if (mean_pos_q < POS_W'(NCI_MANT_W)) begin
      noise_ca = {NCI_EXP_W'(0), mean_q[NCI_MANT_W-1:0]};
    end else begin
      noise_ca = {NCI_EXP_W'(mean_pos_q - POS_W'(NCI_MANT_W - 1)), aligned[NCI_MANT_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    pass_q <= (scaled_q[PROD_W-1:CELL_W] == '0) && (shift_scaled_q > scaled_q[CELL_W-1:0]);
    noise_q <= os_mode ? shift_stat_q : noise_ca;
    noise_tag_q <= shift_tag_q;
    noise_cell_log_q <= shift_log_q;
  end

  // Log of the noise entry
  logic [SIGNIFICAND_W-1:0] noise_sig;
  logic [  SHIFT_W-1:0] noise_shift;
  logic [SIG_LOG_W-1:0] noise_sig_log;

  mrs_cfar_decode u_noise_decode (
    .entry      (noise_q),
    .significand(noise_sig),
    .shift      (noise_shift)
  );

  mrs_log2 #(
    .IN_W(SIGNIFICAND_W)
  ) u_noise_log (
    .value(noise_sig),
    .log2 (noise_sig_log)
  );

  assign noise_log = LOG_W'(noise_sig_log) + LOG_W'({noise_shift, LOG_FRAC_W'(0)});

  // SNR

  always_ff @(posedge clk) begin
    noise_log_q       <= noise_log;
    log_tag_q         <= noise_tag_q;
    log_cell_log_q    <= noise_cell_log_q;
    pass_log_q        <= pass_q;
    noise_log_entry_q <= noise_q;
  end

  assign snr_diff = {1'b0, log_cell_log_q} - {1'b0, noise_log_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_last <= 1'b0;
      out_hit  <= 1'b0;
    end else begin
      out_last <= last_q[DEPTH-1];
      out_hit  <= eval_q[DEPTH-1] && log_tag_q.peak && pass_log_q;
    end
  end

  always_ff @(posedge clk) begin
    out_det.range   <= log_tag_q.row;
    out_det.doppler <= log_tag_q.col;
    out_det.noise   <= noise_log_entry_q;
    out_entry       <= log_tag_q.entry;
    if (snr_diff[LOG_W]) begin
      out_det.snr <= '0;
    end else if (snr_diff[LOG_W-1:SNR_W] != '0) begin
      out_det.snr <= '1;
    end else begin
      out_det.snr <= snr_diff[SNR_W-1:0];
    end
  end

endmodule
