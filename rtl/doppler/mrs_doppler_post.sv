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
  output logic                      wr_valid,
  output logic                      wr_half,
  output logic        [XFORM_W-1:0] wr_channel,
  output logic        [  TAU_W-1:0] wr_tau,
  output mrs_cplx16_t               wr_data   [LANES][RAILS],

  // Pass and saturation events
  output logic             pass_done,
  output logic [LANES-1:0] overflow
);

  localparam int unsigned OUT_SHIFT = ROT_FRAC + GUARD_W;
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
  logic        [    XFORM_W-1:0] write_channel;
  logic                          write_last;
  logic                          last_now;
  logic                          unused_desc;
  logic        [    PHASE_W-1:0] rot_step;
  mrs_rot_t                      rot            [RAILS];
  logic signed [      ROT_W-1:0] rot_re         [RAILS];
  logic signed [      ROT_W-1:0] rot_im         [RAILS];
  logic signed [   SAMPLE_W-1:0] round_i        [LANES] [RAILS];
  logic signed [   SAMPLE_W-1:0] round_q        [LANES] [RAILS];
  logic                          round_sat      [LANES] [RAILS];
  logic        [LANES*RAILS-1:0] sat_out;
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

  // Rotate every output, round to the cube sample and clamp
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_coef
    assign rot_re[rail] = rot[rail].re;
    assign rot_im[rail] = rot[rail].im;
  end

  mrs_doppler_round #(
    .COEF_W(ROT_W),
    .SHIFT (OUT_SHIFT),
    .OUT_W (SAMPLE_W)
  ) u_round (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tau   (in_tau),
    .in_data  (in_data),
    .coef_re  (rot_re),
    .coef_im  (rot_im),
    .out_valid(wr_valid),
    .out_tau  (wr_tau),
    .out_i    (round_i),
    .out_q    (round_q),
    .out_sat  (round_sat)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        wr_data[lane][rail].i    = round_i[lane][rail];
        wr_data[lane][rail].q    = round_q[lane][rail];
        sat_out[lane*RAILS+rail] = round_sat[lane][rail];
      end
    end
  end

  // Descriptor of the transform being written
  assign window_start = wr_valid && (wr_tau == '0);
  assign window_end   = wr_valid && (wr_tau == TAU_W'(HALF_POINTS - 1));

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
