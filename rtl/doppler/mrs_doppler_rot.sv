// TDM phase rotation factors for one output pair

module mrs_doppler_rot
  import mrs_doppler_pkg::*;
(
  input  logic                   clk,
  input  logic     [  TAU_W-1:0] tau,
  input  logic     [PHASE_W-1:0] phase_step,
  output mrs_rot_t               rot       [RAILS]
);

  localparam int unsigned BIN_W = TAU_W + 1;
  localparam int unsigned THETA_PROD_W = BIN_W + PHASE_W + 1;
  localparam int unsigned QUAD_FRAC_W = PHASE_W - 2;
  localparam int unsigned FINE_W = 14;
  localparam int unsigned TWO_PI_W = 17;
  localparam logic [TWO_PI_W-1:0] TWO_PI = 17'd51472;
  localparam int unsigned FINE_PROD_W = FINE_W + TWO_PI_W;
  localparam int unsigned BETA_SHIFT = 19;
  localparam int unsigned BETA_W = 11;
  localparam int unsigned CORR_PROD_W = BETA_W + SINE_W + 1;
  localparam int unsigned CORR_SHIFT = 18;
  localparam logic [SINE_IDX_W-1:0] QUARTER = 9'd256;

  logic signed [       BIN_W-1:0] bin_q          [RAILS];
  logic        [     PHASE_W-1:0] step_q;
  logic        [     PHASE_W-1:0] theta_q        [RAILS];
  logic signed [THETA_PROD_W-1:0] theta_prod     [RAILS];
  logic                           unused_theta;
  logic        [             1:0] quad_q         [RAILS] [6];
  logic        [  SINE_IDX_W-1:0] coarse_q       [RAILS];
  logic signed [      FINE_W-1:0] fine_q         [RAILS];
  logic        [  SINE_IDX_W-1:0] cos_index      [RAILS];
  logic        [      SINE_W-1:0] rom_sin        [RAILS];
  logic        [      SINE_W-1:0] rom_cos        [RAILS];
  logic        [      SINE_W-1:0] sin_q          [RAILS] [4];
  logic        [      SINE_W-1:0] cos_q          [RAILS] [4];
  logic signed [ FINE_PROD_W-1:0] fine_prod_q    [RAILS];
  logic signed [      BETA_W-1:0] beta_q         [RAILS];
  logic signed [ CORR_PROD_W-1:0] sin_corr_prod_q[RAILS];
  logic signed [ CORR_PROD_W-1:0] cos_corr_prod_q[RAILS];
  logic signed [       ROT_W-1:0] sin_corr_q     [RAILS];
  logic signed [       ROT_W-1:0] cos_corr_q     [RAILS];
  logic signed [       ROT_W-1:0] sine_q         [RAILS];
  logic signed [       ROT_W-1:0] cosine_q       [RAILS];

  // Signed Doppler bins of the pair: bitrev(tau) and bitrev(tau) - 64
  always_ff @(posedge clk) begin
    bin_q[0] <= {1'b0, bitrev6(tau)};
    bin_q[1] <= {1'b1, bitrev6(tau)};
    step_q   <= phase_step;
  end

  // Phase in turns, modulo one turn
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_theta
    assign theta_prod[rail] = bin_q[rail] * $signed({1'b0, step_q});
  end

  assign unused_theta = ^{theta_prod[0][THETA_PROD_W-1:PHASE_W], theta_prod[1][THETA_PROD_W-1:PHASE_W]};

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      theta_q[rail] <= theta_prod[rail][PHASE_W-1:0];
    end
  end

  // Split into quadrant, table index and residual angle
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      logic [QUAD_FRAC_W-1:0] alpha;
      alpha = theta_q[rail][QUAD_FRAC_W-1:0];
      quad_q[rail][0] <= theta_q[rail][PHASE_W-1-:2];
      coarse_q[rail] <= SINE_IDX_W'(alpha[QUAD_FRAC_W-1:FINE_W]) + SINE_IDX_W'(alpha[FINE_W-1]);
      fine_q[rail] <= alpha[FINE_W-1:0];
    end
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_table
    assign cos_index[rail] = QUARTER - coarse_q[rail];

    mrs_sine_rom u_sin_rom (
      .index(coarse_q[rail]),
      .value(rom_sin[rail])
    );

    mrs_sine_rom u_cos_rom (
      .index(cos_index[rail]),
      .value(rom_cos[rail])
    );
  end

  // Look up the coarse sine and cosine, scale the residual to radians
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      sin_q[rail][0] <= rom_sin[rail];
      cos_q[rail][0] <= rom_cos[rail];
      fine_prod_q[rail] <= fine_q[rail] * $signed({1'b0, TWO_PI});
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      beta_q[rail] <= BETA_W'((fine_prod_q[rail] + FINE_PROD_W'(1 << (BETA_SHIFT - 1))) >>> BETA_SHIFT);
    end
  end

  // First-order correction: sin(a + b) = sin a + b cos a, cos(a + b) = cos a - b sin a
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      sin_corr_prod_q[rail] <= beta_q[rail] * $signed({1'b0, cos_q[rail][1]});
      cos_corr_prod_q[rail] <= beta_q[rail] * $signed({1'b0, sin_q[rail][1]});
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      sin_corr_q[rail] <= ROT_W'((sin_corr_prod_q[rail]
                                  + CORR_PROD_W'(1 << (CORR_SHIFT - 1))) >>> CORR_SHIFT);
      cos_corr_q[rail] <= ROT_W'((cos_corr_prod_q[rail]
                                  + CORR_PROD_W'(1 << (CORR_SHIFT - 1))) >>> CORR_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      sine_q[rail]   <= $signed({1'b0, sin_q[rail][3]}) + sin_corr_q[rail];
      cosine_q[rail] <= $signed({1'b0, cos_q[rail][3]}) - cos_corr_q[rail];
    end
  end

  // Carry the quadrant and coarse values along
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int stage = 1; stage < 6; stage++) begin
        quad_q[rail][stage] <= quad_q[rail][stage-1];
      end
      for (int stage = 1; stage < 4; stage++) begin
        sin_q[rail][stage] <= sin_q[rail][stage-1];
        cos_q[rail][stage] <= cos_q[rail][stage-1];
      end
    end
  end

  // Map the quadrant and form (cos, -sin)
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      unique case (quad_q[rail][5])
        2'd0: begin
          rot[rail].re <= cosine_q[rail];
          rot[rail].im <= -sine_q[rail];
        end
        2'd1: begin
          rot[rail].re <= -sine_q[rail];
          rot[rail].im <= -cosine_q[rail];
        end
        2'd2: begin
          rot[rail].re <= -cosine_q[rail];
          rot[rail].im <= sine_q[rail];
        end
        default: begin
          rot[rail].re <= sine_q[rail];
          rot[rail].im <= cosine_q[rail];
        end
      endcase
    end
  end

endmodule
