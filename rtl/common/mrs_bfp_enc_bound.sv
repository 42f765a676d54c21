// BFP encoder scale bounds

module mrs_bfp_enc_bound
  import mrs_pkg::*;
#(
  localparam int unsigned SCALES = (BFP_EXP_MAX + 1) << BFP_FRAC_W
) (
  input  logic signed [SAMPLE_W-1:0] peak_high,
  input  logic signed [SAMPLE_W-1:0] peak_low,
  output logic        [  SCALES-1:0] fits
);

  localparam int unsigned BOUND_W = SAMPLE_W + 6;
  localparam int unsigned MANT_HIGH = (1 << BFP_MANT_W) - 1;
  localparam int unsigned MANT_LOW = (1 << BFP_MANT_W) + 1;

  logic signed [BOUND_W-1:0] high_scaled;
  logic signed [BOUND_W-1:0] low_scaled;

  // Work on 16 c, where every bound is an integer
  assign high_scaled = BOUND_W'(peak_high) <<< 4;
  assign low_scaled  = BOUND_W'(peak_low) <<< 4;

  // Compare with every scale at once
  for (genvar k = 0; k < SCALES; k++) begin : g_scale
    localparam int unsigned EXP = k >> BFP_FRAC_W;
    localparam int unsigned DIV = (1 << BFP_FRAC_W) + (k % (1 << BFP_FRAC_W));
    localparam logic signed [BOUND_W-1:0] BOUND_HIGH = BOUND_W'((MANT_HIGH * DIV) << EXP);
    localparam logic signed [BOUND_W-1:0] BOUND_LOW = BOUND_W'((MANT_LOW * DIV) << EXP);

    assign fits[k] = (high_scaled < BOUND_HIGH) && (low_scaled >= -BOUND_LOW);
  end

endmodule
