// BFP harness properties for simulation

module bfp_sva
  import mrs_pkg::*;
#(
  parameter int unsigned PARTS = 2
) (
  input logic                  clk,
  input logic [ BFP_EXP_W-1:0] exp,
  input logic [BFP_FRAC_W-1:0] frac,
  input logic                  scale_fits,
  input logic                  below_fits,
  input logic                  mant_in_range[PARTS],
  input logic                  mant_exact   [PARTS],
  input logic                  error_bounded[PARTS]
);

  // Legal exponent, and the smallest scale that fits the block
  a_exp_max :
  assert property (@(posedge clk) exp <= BFP_EXP_W'(BFP_EXP_MAX));
  a_scale_fits :
  assert property (@(posedge clk) scale_fits);
  a_scale_smallest :
  assert property (@(posedge clk) (exp == '0) && (frac == '0) || !below_fits);

  // No clamp, exact rounding and the error bound of every component
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    a_mant_range :
    assert property (@(posedge clk) mant_in_range[part]);
    a_mant_exact :
    assert property (@(posedge clk) mant_exact[part]);
    a_error :
    assert property (@(posedge clk) error_bounded[part]);
  end

endmodule

bind bfp_formal bfp_sva #(
  .PARTS(PARTS)
) u_sva (
  .clk          (clk),
  .exp          (exp),
  .frac         (frac),
  .scale_fits   (scale_fits),
  .below_fits   (below_fits),
  .mant_in_range(mant_in_range),
  .mant_exact   (mant_exact),
  .error_bounded(error_bounded)
);
