// DDM multiply-accumulate lane

module mrs_snap_ddm_lane
  import mrs_pkg::*;
#(
  localparam int unsigned PRE_W  = SAMPLE_W + 1,
  localparam int unsigned SPLIT  = 8,
  localparam int unsigned HALF_W = DDM_TW_W + PRE_W - SPLIT,
  localparam int unsigned PART_W = SAMPLE_W + DDM_TW_W,
  localparam int unsigned LOW_W  = 19
) (
  input logic clk,

  // Load, accumulate and result enables, the multiply stage between load and
  // accumulate
  input logic load,
  input logic accumulate,
  input logic first,
  input logic result,

  // Slot sample at the load stage and twiddle terms at the multiply stage
  input mrs_cplx16_t                sample,
  input logic signed [DDM_TW_W-1:0] tw_re,
  input logic signed [DDM_TW_W-1:0] tw_diff,
  input logic signed [DDM_TW_W-1:0] tw_sum,

  // Sums of the row, held until the next row ends
  output logic signed [DDM_SUM_W-1:0] sum_i,
  output logic signed [DDM_SUM_W-1:0] sum_q
);

  // The complex product (a + jb)(c + jd) takes three multiplies:
  // k1 = c (a + b), k2 = a (d - c), k3 = b (c + d), with the real part k1 - k3
  // and the imaginary part k1 + k2. k1 is formed as two products of c with the
  // low and high bits of a + b, which both go into the sums, because the whole
  // 18 by 17 product from the shared c does not fit the cycle.
  logic signed [ SAMPLE_W-1:0] a_q;
  logic signed [ SAMPLE_W-1:0] b_q;
  logic signed [    PRE_W-1:0] sum_ab_q;
  logic signed [   HALF_W-1:0] k1_low_q;
  logic signed [   HALF_W-1:0] k1_high_q;
  logic signed [   PART_W-1:0] k2_q;
  logic signed [   PART_W-1:0] k3_q;
  logic        [DDM_SUM_W-1:0] k1_low;
  logic        [DDM_SUM_W-1:0] k1_high;
  logic        [DDM_SUM_W-1:0] k2_ext;
  logic        [DDM_SUM_W-1:0] k3_inv;
  logic        [DDM_SUM_W-1:0] acc_i;
  logic        [DDM_SUM_W-1:0] acc_q;

  // Register the slot sample with a + b
  always_ff @(posedge clk) begin
    if (load) begin
      a_q      <= sample.i;
      b_q      <= sample.q;
      sum_ab_q <= PRE_W'(sample.i) + PRE_W'(sample.q);
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    k1_low_q <= HALF_W'(tw_re * $signed({1'b0, sum_ab_q[SPLIT-1:0]}));
    k1_high_q <= HALF_W'(tw_re * $signed(sum_ab_q[PRE_W-1:SPLIT]));
    k2_q <= PART_W'(a_q * tw_diff);
    k3_q <= PART_W'(b_q * tw_sum);
  end

  // Accumulate over the slots of the row
  assign k1_low  = DDM_SUM_W'(k1_low_q);
  assign k1_high = DDM_SUM_W'(k1_high_q) << SPLIT;
  assign k2_ext  = DDM_SUM_W'(k2_q);
  assign k3_inv  = ~DDM_SUM_W'(k3_q);

  mrs_snap_ddm_acc #(
    .WIDTH(DDM_SUM_W),
    .LOW_W(LOW_W)
  ) u_acc_i (
    .clk     (clk),
    .en      (accumulate),
    .clear   (first),
    .x       (k1_low),
    .y       (k1_high),
    .z       (k3_inv),
    .carry_in(1'b1),
    .value   (acc_i)
  );

  mrs_snap_ddm_acc #(
    .WIDTH(DDM_SUM_W),
    .LOW_W(LOW_W)
  ) u_acc_q (
    .clk     (clk),
    .en      (accumulate),
    .clear   (first),
    .x       (k1_low),
    .y       (k1_high),
    .z       (k2_ext),
    .carry_in(1'b0),
    .value   (acc_q)
  );

  // Hold the sums of the finished row
  always_ff @(posedge clk) begin
    if (result) begin
      sum_i <= acc_i;
      sum_q <= acc_q;
    end
  end

endmodule
