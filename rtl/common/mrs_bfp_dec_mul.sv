// BFP decoder mantissa times d

module mrs_bfp_dec_mul
  import mrs_pkg::*;
#(
  localparam int unsigned PRODUCT_W = BFP_MANT_W + BFP_FRAC_W + 1
) (
  input  logic signed [BFP_MANT_W-1:0] mant,
  input  logic        [BFP_FRAC_W-1:0] frac,
  output logic signed [ PRODUCT_W-1:0] product
);

  logic signed [BFP_FRAC_W+1:0] divisor;

  // Multiply by d = 8 + f
  assign divisor = {2'b01, frac};
  assign product = PRODUCT_W'(mant) * PRODUCT_W'(divisor);

endmodule
