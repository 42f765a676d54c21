// BFP encoder scale pick

module mrs_bfp_enc_pick
  import mrs_pkg::*;
#(
  localparam int unsigned SCALES = (BFP_EXP_MAX + 1) << BFP_FRAC_W
) (
  input  logic [    SCALES-1:0] fits,
  output logic [ BFP_EXP_W-1:0] exp,
  output logic [BFP_FRAC_W-1:0] frac
);

  logic [SCALES-1:0] first;

  // Find the first scale that fits. The bounds rise with the scale index, so
  // fits is a thermometer code and one neighbour decides each bit.
  assign first[0] = fits[0];
  for (genvar k = 1; k < SCALES; k++) begin : g_first
    assign first[k] = fits[k] && !fits[k-1];
  end

  // Encode the one-hot pick
  always_comb begin
    exp  = '0;
    frac = '0;
    for (int k = 0; k < SCALES; k++) begin
      exp |= first[k] ? BFP_EXP_W'(k >> BFP_FRAC_W) : '0;
      frac |= first[k] ? BFP_FRAC_W'(k) : '0;
    end
  end

endmodule
