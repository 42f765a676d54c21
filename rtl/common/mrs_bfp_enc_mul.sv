// BFP encoder reciprocal partial products

module mrs_bfp_enc_mul
  import mrs_pkg::*;
#(
  localparam int unsigned T_W = SAMPLE_W + 3,
  localparam int unsigned HALF_W = BFP_RECIP_W / 2,
  localparam int unsigned PART_W = T_W + HALF_W + 1
) (
  input  logic signed [T_W-1:0]    scaled,
  input  logic [BFP_RECIP_W-1:0]   recip,
  output logic signed [PART_W-1:0] part_low,
  output logic signed [PART_W-1:0] part_high
);

  // The bias of 2^19 keeps negative multiples of d exact, where the
  // rounded-up reciprocal alone gives one less
  localparam int unsigned BIAS_SHIFT = 19;
  localparam logic signed [PART_W-1:0] BIAS = PART_W'(1) << BIAS_SHIFT;

  logic signed [HALF_W:0] recip_low;
  logic signed [HALF_W:0] recip_high;

  // Split the reciprocal into two unsigned halves
  assign recip_low  = {1'b0, recip[HALF_W-1:0]};
  assign recip_high = {1'b0, recip[BFP_RECIP_W-1:HALF_W]};

  // Multiply each half, with the rounding bias folded into the low product
  assign part_low   = PART_W'(scaled) * PART_W'(recip_low) + BIAS;
  assign part_high  = PART_W'(scaled) * PART_W'(recip_high);

endmodule
