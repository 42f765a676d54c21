// BFP encoder mantissa sum

module mrs_bfp_enc_round
  import mrs_pkg::*;
#(
  localparam int unsigned T_W = SAMPLE_W + 3,
  localparam int unsigned HALF_W = BFP_RECIP_W / 2,
  localparam int unsigned PART_W = T_W + HALF_W + 1,
  localparam int unsigned MANT_WIDE_W = PART_W + 1 - (BFP_RECIP_SHIFT - HALF_W)
) (
  input  logic signed [     PART_W-1:0] part_low,
  input  logic signed [     PART_W-1:0] part_high,
  output logic signed [MANT_WIDE_W-1:0] mant_wide
);

  localparam int unsigned SUM_W = PART_W + 1;

  logic signed [SUM_W-1:0] sum;

  // Add the halves above the low product's own bits, which carry nothing
  assign sum       = SUM_W'(part_high) + SUM_W'(part_low >>> HALF_W);
  assign mant_wide = MANT_WIDE_W'(sum >>> (BFP_RECIP_SHIFT - HALF_W));

endmodule
