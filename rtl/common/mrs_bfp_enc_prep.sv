// BFP encoder rounding offset

module mrs_bfp_enc_prep
  import mrs_pkg::*;
#(
  localparam int unsigned T_W = SAMPLE_W + 3
) (
  input  logic signed [  SAMPLE_W-1:0] component,
  input  logic        [ BFP_EXP_W-1:0] exp,
  input  logic        [BFP_FRAC_W-1:0] frac,
  output logic signed [       T_W-1:0] scaled
);

  localparam int unsigned SUM_W = SAMPLE_W + 5;

  logic        [BFP_FRAC_W:0] divisor;
  logic signed [   SUM_W-1:0] offset;
  logic signed [   SUM_W-1:0] sum;
  logic signed [   SUM_W-1:0] shifted;
  logic                       unused_sign;

  // Add half a step to 16 c
  assign divisor     = {1'b1, frac};
  assign offset      = SUM_W'(divisor) << exp;
  assign sum         = (SUM_W'(component) <<< 4) + offset;

  // Divide by 2^(e + 1); the result always fits in T_W bits
  assign shifted     = sum >>> ({1'b0, exp} + 1'b1);
  assign scaled      = T_W'(shifted);

  assign unused_sign = ^shifted[SUM_W-1:T_W];

endmodule
