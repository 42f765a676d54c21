// BFP encoder and decoder proof harness

module bfp_formal
  import mrs_pkg::*;
#(
  localparam int unsigned PARTS = 2,
  localparam int unsigned SCALES = (BFP_EXP_MAX + 1) << BFP_FRAC_W,
  localparam int unsigned T_W = SAMPLE_W + 3,
  localparam int unsigned PART_W = T_W + BFP_RECIP_W / 2 + 1,
  localparam int unsigned MANT_WIDE_W = PART_W + 1 - (BFP_RECIP_SHIFT - BFP_RECIP_W / 2),
  localparam int unsigned PRODUCT_W = BFP_MANT_W + BFP_FRAC_W + 1,
  localparam int unsigned WIDE_W = 32
) (
  input logic                       clk,
  input logic signed [SAMPLE_W-1:0] component[PARTS]
);

  logic signed [   SAMPLE_W-1:0] peak_high;
  logic signed [   SAMPLE_W-1:0] peak_low;
  logic        [     SCALES-1:0] fits;
  logic        [  BFP_EXP_W-1:0] exp;
  logic        [ BFP_FRAC_W-1:0] frac;
  logic        [BFP_RECIP_W-1:0] recip;
  logic signed [        T_W-1:0] scaled       [PARTS];
  logic signed [     PART_W-1:0] part_low     [PARTS];
  logic signed [     PART_W-1:0] part_high    [PARTS];
  logic signed [MANT_WIDE_W-1:0] mant_wide    [PARTS];
  logic signed [  PRODUCT_W-1:0] product      [PARTS];
  logic signed [   SAMPLE_W-1:0] decoded      [PARTS];

  logic signed [     WIDE_W-1:0] step;
  logic signed [     WIDE_W-1:0] step_below;
  logic signed [     WIDE_W-1:0] high_scaled;
  logic signed [     WIDE_W-1:0] low_scaled;
  logic                          scale_fits;
  logic                          below_fits;
  logic                          mant_in_range[PARTS];
  logic                          mant_exact   [PARTS];
  logic                          error_bounded[PARTS];

  // Block of one receiver: the peaks of its two components
  assign peak_high = (component[0] > component[1]) ? component[0] : component[1];
  assign peak_low  = (component[0] < component[1]) ? component[0] : component[1];

  mrs_bfp_enc_bound u_bound (
    .peak_high(peak_high),
    .peak_low (peak_low),
    .fits     (fits)
  );

  mrs_bfp_enc_pick u_pick (
    .fits(fits),
    .exp (exp),
    .frac(frac)
  );

  // Encode and decode each component, with the reciprocal that the encoder registers
  assign recip = BFP_RECIP[frac];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    mrs_bfp_enc_prep u_prep (
      .component(component[part]),
      .exp      (exp),
      .frac     (frac),
      .scaled   (scaled[part])
    );

    mrs_bfp_enc_mul u_mul (
      .scaled   (scaled[part]),
      .recip    (recip),
      .part_low (part_low[part]),
      .part_high(part_high[part])
    );

    mrs_bfp_enc_round u_round (
      .part_low (part_low[part]),
      .part_high(part_high[part]),
      .mant_wide(mant_wide[part])
    );

    mrs_bfp_dec_mul u_dec_mul (
      .mant   (BFP_MANT_W'(mant_wide[part])),
      .frac   (frac),
      .product(product[part])
    );

    mrs_bfp_dec_round u_dec_round (
      .product(product[part]),
      .exp    (exp),
      .sample (decoded[part])
    );
  end

  // Step of the chosen scale and of the one below, as 16 times the step
  assign step = WIDE_W'({1'b1, frac}) <<< exp;
  always_comb begin
    if (frac != '0) begin
      step_below = WIDE_W'({1'b1, frac - 1'b1}) <<< exp;
    end else begin
      step_below = WIDE_W'(4'd15) <<< (exp - 1'b1);
    end
  end

  // Bounds of both scales
  assign high_scaled = WIDE_W'(peak_high) <<< 4;
  assign low_scaled  = WIDE_W'(peak_low) <<< 4;
  assign scale_fits  = (high_scaled < 127 * step) && (-low_scaled <= 129 * step);
  assign below_fits  = (high_scaled < 127 * step_below) && (-low_scaled <= 129 * step_below);

  // Mantissa range, exact rounding and the error after decoding
  for (genvar part = 0; part < PARTS; part++) begin : g_check
    logic signed [WIDE_W-1:0] sixteen_c;
    logic signed [WIDE_W-1:0] twice_mant;
    logic signed [WIDE_W-1:0] error;

    assign sixteen_c = WIDE_W'(component[part]) <<< 4;
    assign twice_mant = WIDE_W'(mant_wide[part]) <<< 1;
    assign error = (WIDE_W'(decoded[part]) <<< 4) - sixteen_c;

    assign mant_in_range[part] = (mant_wide[part] >= -64) && (mant_wide[part] <= 63);
    assign mant_exact[part] = (twice_mant * step <= sixteen_c + step)
                           && (sixteen_c + step < (twice_mant + 2) * step);
    assign error_bounded[part] = (error <= step + ((exp < 3) ? 8 : 0))
                              && (-error <= step + ((exp < 3) ? 8 : 0));
  end

  always @(posedge clk) begin
    a_exp_max : assert (exp <= BFP_EXP_W'(BFP_EXP_MAX));
    a_scale_fits : assert (scale_fits);
    a_scale_smallest : assert (((exp == '0) && (frac == '0)) || !below_fits);
    a_mant_range_0 : assert (mant_in_range[0]);
    a_mant_range_1 : assert (mant_in_range[1]);
    a_mant_exact_0 : assert (mant_exact[0]);
    a_mant_exact_1 : assert (mant_exact[1]);
    a_error_0 : assert (error_bounded[0]);
    a_error_1 : assert (error_bounded[1]);
  end

endmodule
