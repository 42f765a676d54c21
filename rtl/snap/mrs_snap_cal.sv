// Snapshot channel calibration

module mrs_snap_cal
  import mrs_pkg::*;
#(
  localparam int unsigned COEF_W = 16,
  localparam int unsigned PROD_W = SAMPLE_W + COEF_W + 1,
  localparam int unsigned ROUND_SHIFT = 12,
  localparam int unsigned ROUND_W = PROD_W - ROUND_SHIFT,
  localparam logic signed [ROUND_W-1:0] SAT_MAX = ROUND_W'((1 << (CAL_W - 1)) - 1),
  localparam logic signed [ROUND_W-1:0] SAT_MIN = -ROUND_W'(1 << (CAL_W - 1))
) (
  input  logic                         clk,
  input  mrs_cplx16_t                  sample,
  input  logic          [2*COEF_W-1:0] coef,
  output mrs_cplx_cal_t                value
);

  logic signed [ PROD_W-1:0] prod_i;
  logic signed [ PROD_W-1:0] prod_q;
  logic signed [ROUND_W-1:0] round_i;
  logic signed [ROUND_W-1:0] round_q;

  // Multiply by the coefficient over three stages
  mrs_cmul #(
    .A_W(SAMPLE_W),
    .B_W(COEF_W)
  ) u_cmul (
    .clk (clk),
    .en  (1'b1),
    .a_re(sample.i),
    .a_im(sample.q),
    .b_re(coef[COEF_W-1:0]),
    .b_im(coef[2*COEF_W-1:COEF_W]),
    .p_re(prod_i),
    .p_im(prod_q)
  );

  // Round by 2^12: the carry of the half-LSB add is bit 11 of the product
  assign round_i = ROUND_W'(prod_i >>> ROUND_SHIFT) + ROUND_W'($signed(
    {1'b0, prod_i[ROUND_SHIFT-1]}
  ));
  assign round_q = ROUND_W'(prod_q >>> ROUND_SHIFT) + ROUND_W'($signed(
    {1'b0, prod_q[ROUND_SHIFT-1]}
  ));

  // Saturate to the element width
  assign value.i = saturate(round_i);
  assign value.q = saturate(round_q);

  function automatic logic signed [CAL_W-1:0] saturate(input logic signed [ROUND_W-1:0] v);
    if (v > SAT_MAX) begin
      return CAL_W'(SAT_MAX);
    end else if (v < SAT_MIN) begin
      return CAL_W'(SAT_MIN);
    end else begin
      return CAL_W'(v);
    end
  endfunction

endmodule
