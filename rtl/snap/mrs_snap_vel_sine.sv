// Velocity rotation factor from a phase

module mrs_snap_vel_sine #(
  localparam int unsigned TURN_W  = 17,
  localparam int unsigned ROT_W   = 18,
  localparam int unsigned INDEX_W = 9,
  localparam int unsigned SINE_W  = 17
) (
  input  logic                     clk,
  input  logic        [TURN_W-1:0] turn,
  output logic signed [ ROT_W-1:0] rot_re,
  output logic signed [ ROT_W-1:0] rot_im
);

  // The phase is turn / 2^17 turns, which is theta with its seven zero low
  // bits dropped. The residual angle alpha[13:0] of the quarter-wave split is
  // then turn[6:0] followed by seven zeros, so beta = round(f * 51472, 19)
  // reduces to round(turn[6:0] * 51472, 12) on a 7-bit f.
  localparam int unsigned FINE_W = 7;
  localparam int unsigned COARSE_W = 8;
  localparam int unsigned TWO_PI_W = 17;
  localparam logic [TWO_PI_W-1:0] TWO_PI = 17'd51472;
  localparam int unsigned FINE_PROD_W = FINE_W + TWO_PI_W;
  localparam int unsigned BETA_SHIFT = 12;
  localparam int unsigned BETA_W = 11;
  localparam int unsigned SINE_LOW_W = 8;
  localparam int unsigned SINE_HIGH_W = SINE_W - SINE_LOW_W;
  localparam int unsigned HIGH_PROD_W = BETA_W + SINE_HIGH_W + 1;
  localparam int unsigned LOW_PROD_W = BETA_W + SINE_LOW_W + 1;
  localparam int unsigned CORR_PROD_W = BETA_W + SINE_W + 1;
  localparam int unsigned CORR_SHIFT = 18;
  localparam int unsigned SINE_STAGES = 3;
  localparam int unsigned QUAD_STAGES = 4;

  logic        [    INDEX_W-1:0] coarse;
  logic signed [     FINE_W-1:0] fine;
  logic signed [FINE_PROD_W-1:0] fine_prod;
  logic        [     SINE_W-1:0] rom_sin;
  logic        [     SINE_W-1:0] rom_cos;
  logic        [            1:0] quad_q          [QUAD_STAGES];
  logic        [     SINE_W-1:0] sin_q           [SINE_STAGES];
  logic        [     SINE_W-1:0] cos_q           [SINE_STAGES];
  logic signed [     BETA_W-1:0] beta_q;
  logic signed [HIGH_PROD_W-1:0] sin_high_q;
  logic signed [ LOW_PROD_W-1:0] sin_low_q;
  logic signed [HIGH_PROD_W-1:0] cos_high_q;
  logic signed [ LOW_PROD_W-1:0] cos_low_q;
  logic signed [CORR_PROD_W-1:0] sin_corr_prod_q;
  logic signed [CORR_PROD_W-1:0] cos_corr_prod_q;
  logic signed [      ROT_W-1:0] sine_q;
  logic signed [      ROT_W-1:0] cosine_q;

  // Split into quadrant, table index and residual angle
  assign coarse = INDEX_W'(turn[FINE_W+COARSE_W-1:FINE_W]) + INDEX_W'(turn[FINE_W-1]);
  assign fine   = turn[FINE_W-1:0];

  mrs_snap_vel_rom u_rom (
    .index    (coarse),
    .sin_value(rom_sin),
    .cos_value(rom_cos)
  );

  // Look up the coarse sine and cosine, scale the residual to radians
  assign fine_prod = fine * $signed({1'b0, TWO_PI});

  always_ff @(posedge clk) begin
    quad_q[0] <= turn[TURN_W-1-:2];
    sin_q[0]  <= rom_sin;
    cos_q[0]  <= rom_cos;
    beta_q    <= BETA_W'((fine_prod + FINE_PROD_W'(1 << (BETA_SHIFT - 1))) >>> BETA_SHIFT);
  end

  // First-order correction: sin(a + b) = sin a + b cos a, cos(a + b) = cos a - b sin a.
  // The table value is split at bit 8, so each product takes two stages.
  always_ff @(posedge clk) begin
    sin_high_q <= beta_q * $signed({1'b0, cos_q[0][SINE_W-1:SINE_LOW_W]});
    sin_low_q  <= beta_q * $signed({1'b0, cos_q[0][SINE_LOW_W-1:0]});
    cos_high_q <= beta_q * $signed({1'b0, sin_q[0][SINE_W-1:SINE_LOW_W]});
    cos_low_q  <= beta_q * $signed({1'b0, sin_q[0][SINE_LOW_W-1:0]});
  end

  always_ff @(posedge clk) begin
    sin_corr_prod_q <= (CORR_PROD_W'(sin_high_q) <<< SINE_LOW_W) + CORR_PROD_W'(sin_low_q);
    cos_corr_prod_q <= (CORR_PROD_W'(cos_high_q) <<< SINE_LOW_W) + CORR_PROD_W'(cos_low_q);
  end

  // Round the corrections and apply them; the rounding bit enters the same add
  always_ff @(posedge clk) begin
    sine_q <= $signed(
        {1'b0, sin_q[SINE_STAGES-1]}
    ) + ROT_W'(sin_corr_prod_q >>> CORR_SHIFT) + ROT_W'($signed(
        {1'b0, sin_corr_prod_q[CORR_SHIFT-1]}
    ));
    cosine_q <= $signed(
        {1'b0, cos_q[SINE_STAGES-1]}
    ) - ROT_W'(cos_corr_prod_q >>> CORR_SHIFT) - ROT_W'($signed(
        {1'b0, cos_corr_prod_q[CORR_SHIFT-1]}
    ));
  end

  // Carry the quadrant and coarse values along
  always_ff @(posedge clk) begin
    for (int stage = 1; stage < QUAD_STAGES; stage++) begin
      quad_q[stage] <= quad_q[stage-1];
    end
    for (int stage = 1; stage < SINE_STAGES; stage++) begin
      sin_q[stage] <= sin_q[stage-1];
      cos_q[stage] <= cos_q[stage-1];
    end
  end

  // Map the quadrant and form (cos, -sin); the caller registers the result
  always_comb begin
    unique case (quad_q[QUAD_STAGES-1])
      2'd0: begin
        rot_re = cosine_q;
        rot_im = -sine_q;
      end
      2'd1: begin
        rot_re = -sine_q;
        rot_im = -cosine_q;
      end
      2'd2: begin
        rot_re = -cosine_q;
        rot_im = sine_q;
      end
      default: begin
        rot_re = sine_q;
        rot_im = cosine_q;
      end
    endcase
  end

endmodule
