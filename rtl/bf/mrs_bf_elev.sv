// Elevation beam peak and parabolic refinement

module mrs_bf_elev
  import mrs_pkg::*;
#(
  localparam int unsigned POS_W = $clog2(N_EL),
  localparam int unsigned POWER_W = 32,
  localparam int unsigned CUT_W = 15,
  localparam int unsigned CUT_SHIFT_W = 5,
  localparam int unsigned LOD_W = $clog2(POWER_W),
  localparam int unsigned DEN_W = CUT_W + 2,
  localparam int unsigned NUM_W = CUT_W + 10,
  localparam int unsigned QUO_W = FRAC_W,
  localparam int unsigned TAG_W = POS_W + 2,
  localparam logic signed [FRAC_W-1:0] FRAC_MAX = 127
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic        [  POS_W-1:0] in_pos,
  input  logic        [POWER_W-1:0] in_power,
  output logic                      out_valid,
  output logic        [  POS_W-1:0] out_beam,
  output logic signed [ FRAC_W-1:0] out_frac
);

  logic        [      POS_W-1:0] beam;
  logic                          take;
  logic        [    POWER_W-1:0] power_q       [N_EL];
  logic        [      POS_W-1:0] best_beam_q;
  logic        [    POWER_W-1:0] best_power_q;
  logic                          done_q;

  logic                          pick_valid_q;
  logic        [      POS_W-1:0] pick_beam_q;
  logic        [    POWER_W-1:0] pick_peak_q;
  logic        [    POWER_W-1:0] pick_below_q;
  logic        [    POWER_W-1:0] pick_above_q;

  logic        [      LOD_W-1:0] lead;
  logic        [CUT_SHIFT_W-1:0] cut;
  logic                          cut_valid_q;
  logic        [      POS_W-1:0] cut_beam_q;
  logic        [      CUT_W-1:0] cut_peak_q;
  logic        [      CUT_W-1:0] cut_below_q;
  logic        [      CUT_W-1:0] cut_above_q;

  logic                          curve_valid_q;
  logic        [      POS_W-1:0] curve_beam_q;
  logic        [      DEN_W-1:0] curve_q;
  logic signed [        CUT_W:0] slope_q;
  logic        [      CUT_W-1:0] slope_abs;

  logic        [      NUM_W-1:0] numerator;
  logic        [      DEN_W-1:0] denominator;
  logic        [      TAG_W-1:0] div_in_tag;
  logic                          div_valid;
  logic                          div_out_valid;
  logic        [      QUO_W-1:0] quotient;
  logic        [      TAG_W-1:0] div_out_tag;
  logic                          div_zero;
  logic                          div_negative;

  logic                          frac_valid_q;
  logic        [      POS_W-1:0] frac_beam_q;
  logic signed [     FRAC_W-1:0] frac_q;

  // Beams leave the transform in bit-reversed order
  always_comb begin
    for (int i = 0; i < POS_W; i++) begin
      beam[i] = in_pos[POS_W-1-i];
    end
  end

  // Keep every beam power and the strongest beam, the lowest index among equals
  assign take = (in_pos == '0) || (in_power > best_power_q)
             || ((in_power == best_power_q) && (beam < best_beam_q));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      power_q[beam] <= in_power;
      if (take) begin
        best_beam_q  <= beam;
        best_power_q <= in_power;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= in_valid && (in_pos == POS_W'(N_EL - 1));
    end
  end

  // Pick the peak and its neighbours, which wrap around the beams
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      pick_beam_q  <= best_beam_q;
      pick_peak_q  <= best_power_q;
      pick_below_q <= power_q[best_beam_q-1'b1];
      pick_above_q <= power_q[best_beam_q+1'b1];
    end
  end

  // Cut the three powers to 15 bits by the shift that fits the peak
  always_comb begin
    lead = '0;
    for (int i = 0; i < POWER_W; i++) begin
      if (pick_peak_q[i]) begin
        lead = LOD_W'(i);
      end
    end
  end

  assign cut = (lead >= LOD_W'(CUT_W)) ? CUT_SHIFT_W'(lead - LOD_W'(CUT_W - 1)) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
    end else begin
      cut_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    cut_beam_q  <= pick_beam_q;
    cut_peak_q  <= CUT_W'(pick_peak_q >> cut);
    cut_below_q <= CUT_W'(pick_below_q >> cut);
    cut_above_q <= CUT_W'(pick_above_q >> cut);
  end

  // Curvature and slope of the parabola
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      curve_valid_q <= 1'b0;
    end else begin
      curve_valid_q <= cut_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    curve_beam_q <= cut_beam_q;
    curve_q      <= {cut_peak_q, 1'b0} - DEN_W'(cut_below_q) - DEN_W'(cut_above_q);
    slope_q      <= $signed({1'b0, cut_above_q}) - $signed({1'b0, cut_below_q});
  end

  // Divide 256 |d| + D by 2 D, rounding the vertex to the nearest 1/256 of a beam
  assign slope_abs   = slope_q[CUT_W] ? CUT_W'(-slope_q) : CUT_W'(slope_q);
  assign numerator   = NUM_W'({slope_abs, 8'b0}) + NUM_W'(curve_q);
  assign denominator = {curve_q[DEN_W-2:0], 1'b0};
  assign div_valid   = curve_valid_q;
  assign div_in_tag  = {curve_q == '0, slope_q[CUT_W], curve_beam_q};

  mrs_div #(
    .N_W  (NUM_W),
    .D_W  (DEN_W),
    .Q_W  (QUO_W),
    .TAG_W(TAG_W)
  ) u_div (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (div_valid),
    .numerator  (numerator),
    .denominator(denominator),
    .in_tag     (div_in_tag),
    .out_valid  (div_out_valid),
    .quotient   (quotient),
    .out_tag    (div_out_tag)
  );

  // Apply the sign and clamp
  assign div_zero     = div_out_tag[TAG_W-1];
  assign div_negative = div_out_tag[TAG_W-2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_valid_q <= 1'b0;
    end else begin
      frac_valid_q <= div_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    frac_beam_q <= div_out_tag[POS_W-1:0];
    if (div_zero) begin
      frac_q <= '0;
    end else if (div_negative) begin
      frac_q <= FRAC_W'(-$signed({1'b0, quotient}));
    end else if (quotient > QUO_W'(FRAC_MAX)) begin
      frac_q <= FRAC_MAX;
    end else begin
      frac_q <= FRAC_W'($signed({1'b0, quotient}));
    end
  end

  assign out_valid = frac_valid_q;
  assign out_beam  = frac_beam_q;
  assign out_frac  = frac_q;

endmodule
