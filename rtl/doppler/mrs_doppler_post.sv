// Doppler TDM phase correction and output rounding

module mrs_doppler_post
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned EARLY = 9
) (
  input logic clk,
  input logic rst_n,

  // Transform descriptors from the feed
  input  logic       desc_push,
  input  mrs_xform_t desc_in,
  output logic       desc_room,

  // FFT output
  input logic                   early_valid,
  input logic                   in_valid,
  input logic       [TAU_W-1:0] in_tau,
  input mrs_dlane_t             in_data,

  // Output buffer writes
  output logic                        wr_valid,
  output logic                        wr_half,
  output logic        [PAIR_CH_W-1:0] wr_channel,
  output logic        [    TAU_W-1:0] wr_tau,
  output mrs_cplx16_t                 wr_data   [LANES][RAILS],

  // Pass and saturation events
  output logic             pass_done,
  output logic [LANES-1:0] overflow
);

  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned LATENCY = MUL_LAT + 1;
  localparam int unsigned PROD_W = DATA_W + ROT_W + 1;
  localparam int unsigned OUT_SHIFT = ROT_FRAC + GUARD_W;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = 16'sh7fff;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = 16'sh8000;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = $bits(mrs_xform_t);
  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);

  logic                          desc_valid;
  logic                          desc_pop;
  logic        [     DESC_W-1:0] desc_head_bits;
  mrs_xform_t                    desc_head;
  logic        [ DESC_CNT_W-1:0] desc_count;
  logic        [      TAU_W-1:0] early_tau;
  logic                          early_start;
  mrs_xform_t                    desc_rot;
  logic                          write_half;
  logic        [  PAIR_CH_W-1:0] write_channel;
  logic                          write_last;
  logic                          last_now;
  logic                          unused_desc;
  logic        [    PHASE_W-1:0] rot_step;
  mrs_rot_t                      rot            [  RAILS];
  logic signed [     PROD_W-1:0] prod_i         [  LANES] [RAILS];
  logic signed [     PROD_W-1:0] prod_q         [  LANES] [RAILS];
  logic        [LANES*RAILS-1:0] sat_delay      [MUL_LAT];
  logic        [LANES*RAILS-1:0] sat_out;
  logic        [    LATENCY-1:0] valid_delay;
  logic        [      TAU_W-1:0] tau_delay      [LATENCY];
  logic        [      LANES-1:0] sat_lane;
  logic        [      LANES-1:0] sat_seen;
  logic                          window_start;
  logic                          window_end;

  // Descriptor queue
  mrs_fifo #(
    .WIDTH(DESC_W),
    .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (desc_push),
    .in_ready (desc_room),
    .in_data  (desc_in),
    .out_valid(desc_valid),
    .out_ready(desc_pop),
    .out_data (desc_head_bits),
    .count    (desc_count)
  );

  assign desc_head = mrs_xform_t'(desc_head_bits);

  // Fill level watched by the checker only
  assign unused_desc = ^desc_count;

  // Take the next descriptor as its output window is announced
  assign early_tau   = in_tau + TAU_W'(EARLY);
  assign early_start = early_valid && (early_tau == '0);
  assign desc_pop    = early_start && desc_valid;
  assign rot_step    = early_start ? desc_head.phase_step : desc_rot.phase_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_rot <= '0;
    end else if (early_start) begin
      desc_rot <= desc_head;
    end
  end

  mrs_doppler_rot u_rot (
    .clk       (clk),
    .tau       (early_tau),
    .phase_step(rot_step),
    .rot       (rot)
  );

  // Rotate every output
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      mrs_cmul #(
        .A_W(DATA_W),
        .B_W(ROT_W)
      ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(in_data[lane][rail].i),
        .a_im(in_data[lane][rail].q),
        .b_re(rot[rail].re),
        .b_im(rot[rail].im),
        .p_re(prod_i[lane][rail]),
        .p_im(prod_q[lane][rail])
      );
    end
  end

  // Carry timing and saturation history past the multiplier
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        sat_delay[0][lane*RAILS+rail] <= in_data[lane][rail].sat;
      end
    end
    for (int stage = 1; stage < MUL_LAT; stage++) begin
      sat_delay[stage] <= sat_delay[stage-1];
    end
    tau_delay[0] <= in_tau;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tau_delay[stage] <= tau_delay[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= LATENCY'({valid_delay, in_valid});
    end
  end

  // Round to the cube sample and clamp
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        logic signed [PROD_W-1:0] rounded_i;
        logic signed [PROD_W-1:0] rounded_q;
        logic                     clamp_i;
        logic                     clamp_q;
        rounded_i = (prod_i[lane][rail] + PROD_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
        rounded_q = (prod_q[lane][rail] + PROD_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
        clamp_i   = (rounded_i > PROD_W'(SAMPLE_MAX)) || (rounded_i < PROD_W'(SAMPLE_MIN));
        clamp_q   = (rounded_q > PROD_W'(SAMPLE_MAX)) || (rounded_q < PROD_W'(SAMPLE_MIN));
        if (rounded_i > PROD_W'(SAMPLE_MAX)) begin
          wr_data[lane][rail].i <= SAMPLE_MAX;
        end else if (rounded_i < PROD_W'(SAMPLE_MIN)) begin
          wr_data[lane][rail].i <= SAMPLE_MIN;
        end else begin
          wr_data[lane][rail].i <= SAMPLE_W'(rounded_i);
        end
        if (rounded_q > PROD_W'(SAMPLE_MAX)) begin
          wr_data[lane][rail].q <= SAMPLE_MAX;
        end else if (rounded_q < PROD_W'(SAMPLE_MIN)) begin
          wr_data[lane][rail].q <= SAMPLE_MIN;
        end else begin
          wr_data[lane][rail].q <= SAMPLE_W'(rounded_q);
        end
        sat_out[lane*RAILS+rail] <= sat_delay[MUL_LAT-1][lane*RAILS+rail] | clamp_i | clamp_q;
      end
    end
  end

  assign wr_valid = valid_delay[LATENCY-1];
  assign wr_tau = tau_delay[LATENCY-1];

  // Descriptor of the transform being written
  assign window_start = wr_valid && (wr_tau == '0);
  assign window_end = wr_valid && (wr_tau == TAU_W'(HALF_POINTS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_half    <= 1'b0;
      write_channel <= '0;
      write_last    <= 1'b0;
    end else if (window_start) begin
      write_half    <= desc_rot.half;
      write_channel <= desc_rot.channel;
      write_last    <= desc_rot.last;
    end
  end

  assign wr_half    = window_start ? desc_rot.half : write_half;
  assign wr_channel = window_start ? desc_rot.channel : write_channel;
  assign last_now   = window_start ? desc_rot.last : write_last;

  // One saturation event per transform
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sat_lane[lane] = |sat_out[lane*RAILS+:RAILS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_seen <= '0;
    end else if (window_start) begin
      sat_seen <= sat_lane;
    end else if (wr_valid) begin
      sat_seen <= sat_seen | sat_lane;
    end
  end

  assign overflow  = window_end ? (sat_seen | sat_lane) : '0;
  assign pass_done = window_end && last_now;

endmodule
