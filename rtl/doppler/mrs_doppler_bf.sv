// Doppler butterfly stage

module mrs_doppler_bf
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned STAGE = 0
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   shift_en,
  input  logic                   in_valid,
  input  logic       [TAU_W-1:0] in_tau,
  input  mrs_dlane_t             in_data,
  output logic                   out_valid,
  output logic       [TAU_W-1:0] out_tau,
  output mrs_dlane_t             out_data
);

  localparam int unsigned SPAN_LOG = FFT_STAGES - 1 - STAGE;
  localparam bit HAS_ROTATE = (STAGE % 2 == 0) && (STAGE < FFT_STAGES - 1);
  localparam int unsigned SUM_W = DATA_W + 1;

  typedef struct packed {
    logic                    sat;
    logic signed [SUM_W-1:0] sum_i;
    logic signed [SUM_W-1:0] sum_q;
    logic signed [SUM_W-1:0] diff_i;
    logic signed [SUM_W-1:0] diff_q;
    logic signed [SUM_W-1:0] neg_diff_i;
  } sums_t;

  sums_t [LANES-1:0] sums_q;
  logic              rotate_q;
  logic              valid_q;
  logic  [TAU_W-1:0] tau_q;
  logic              rotate;

  // Lower output of the first three even stages turns by -j in the second half of a block
  if (HAS_ROTATE) begin : g_rotate
    assign rotate = in_tau[SPAN_LOG-1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // Form sums and differences
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sums_q[lane].sat <= in_data[lane][0].sat | in_data[lane][1].sat;
      sums_q[lane].sum_i <= SUM_W'(in_data[lane][0].i) + SUM_W'(in_data[lane][1].i);
      sums_q[lane].sum_q <= SUM_W'(in_data[lane][0].q) + SUM_W'(in_data[lane][1].q);
      sums_q[lane].diff_i <= SUM_W'(in_data[lane][0].i) - SUM_W'(in_data[lane][1].i);
      sums_q[lane].diff_q <= SUM_W'(in_data[lane][0].q) - SUM_W'(in_data[lane][1].q);
      sums_q[lane].neg_diff_i <= SUM_W'(in_data[lane][1].i) - SUM_W'(in_data[lane][0].i);
    end
    rotate_q <= rotate;
    tau_q    <= in_tau;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= in_valid;
      out_valid <= valid_q;
    end
  end

  // Halve, turn and clamp. The negated real part is halved without the rounding
  // offset because -round(v, 1) equals floor(-v / 2).
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W:0] upper_i;
      logic signed [SUM_W:0] upper_q;
      logic signed [SUM_W:0] lower_i;
      logic signed [SUM_W:0] lower_q;
      logic signed [SUM_W:0] lower_neg_i;
      mrs_clamp_t            clamp_upper_i;
      mrs_clamp_t            clamp_upper_q;
      mrs_clamp_t            clamp_lower_i;
      mrs_clamp_t            clamp_lower_q;

      upper_i     = (SUM_W + 1)'(sums_q[lane].sum_i);
      upper_q     = (SUM_W + 1)'(sums_q[lane].sum_q);
      lower_i     = (SUM_W + 1)'(sums_q[lane].diff_i);
      lower_q     = (SUM_W + 1)'(sums_q[lane].diff_q);
      lower_neg_i = (SUM_W + 1)'(sums_q[lane].neg_diff_i);
      if (shift_en) begin
        upper_i     = (upper_i + 1) >>> 1;
        upper_q     = (upper_q + 1) >>> 1;
        lower_i     = (lower_i + 1) >>> 1;
        lower_q     = (lower_q + 1) >>> 1;
        lower_neg_i = lower_neg_i >>> 1;
      end

      clamp_upper_i = clamp_data(48'(upper_i));
      clamp_upper_q = clamp_data(48'(upper_q));
      if (rotate_q) begin
        clamp_lower_i = clamp_data(48'(lower_q));
        clamp_lower_q = clamp_data(48'(lower_neg_i));
      end else begin
        clamp_lower_i = clamp_data(48'(lower_i));
        clamp_lower_q = clamp_data(48'(lower_q));
      end

      out_data[lane][0].i   <= clamp_upper_i.value;
      out_data[lane][0].q   <= clamp_upper_q.value;
      out_data[lane][0].sat <= sums_q[lane].sat | clamp_upper_i.clamped | clamp_upper_q.clamped;
      out_data[lane][1].i   <= clamp_lower_i.value;
      out_data[lane][1].q   <= clamp_lower_q.value;
      out_data[lane][1].sat <= sums_q[lane].sat | clamp_lower_i.clamped | clamp_lower_q.clamped;
    end
    out_tau <= tau_q;
  end

endmodule
