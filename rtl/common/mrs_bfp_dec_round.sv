// BFP decoder shift, round and saturation

module mrs_bfp_dec_round
  import mrs_pkg::*;
#(
  localparam int unsigned PRODUCT_W = BFP_MANT_W + BFP_FRAC_W + 1
) (
  input  logic signed [PRODUCT_W-1:0] product,
  input  logic        [BFP_EXP_W-1:0] exp,
  output logic signed [ SAMPLE_W-1:0] sample
);

  localparam int unsigned SCALED_W = PRODUCT_W + BFP_EXP_MAX + 1;
  localparam int unsigned ROUND_W = SCALED_W - 3;
  localparam logic signed [ROUND_W-1:0] SAT_MAX = ROUND_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] SAT_MIN = -ROUND_W'(1 << (SAMPLE_W - 1));

  logic signed [SCALED_W-1:0] scaled;
  logic signed [ ROUND_W-1:0] rounded;

  // Scale by 2^e and round off the three fraction bits
  assign scaled  = (SCALED_W'(product) <<< exp) + SCALED_W'(4);
  assign rounded = ROUND_W'(scaled >>> 3);

  // Saturate, and give zero for an exponent out of range
  always_comb begin
    if (exp > BFP_EXP_W'(BFP_EXP_MAX)) begin
      sample = '0;
    end else if (rounded > SAT_MAX) begin
      sample = SAMPLE_W'(SAT_MAX);
    end else if (rounded < SAT_MIN) begin
      sample = SAMPLE_W'(SAT_MIN);
    end else begin
      sample = SAMPLE_W'(rounded);
    end
  end

endmodule
