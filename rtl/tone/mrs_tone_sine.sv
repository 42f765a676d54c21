// Cosine and sine of a tone phase within its quadrant

module mrs_tone_sine
  import mrs_pkg::*;
#(
  localparam int unsigned ROT_W = 18
) (
  input  logic                           clk,
  input  logic        [TONE_PHASE_W-1:0] theta,
  output logic        [             1:0] quad,
  output logic signed [       ROT_W-1:0] sn,
  output logic signed [       ROT_W-1:0] cs
);

  localparam int unsigned QUAD_FRAC_W = TONE_PHASE_W - 2;
  localparam int unsigned FINE_W = 14;
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned SINE_W = 17;
  localparam logic [INDEX_W-1:0] QUARTER = 9'd256;
  localparam int unsigned TWO_PI_W = 17;
  localparam logic [TWO_PI_W-1:0] TWO_PI = 17'd51472;
  localparam int unsigned FINE_PROD_W = FINE_W + TWO_PI_W;
  localparam int unsigned BETA_SHIFT = 19;
  localparam int unsigned BETA_W = 11;
  localparam int unsigned SINE_LOW_W = 8;
  localparam int unsigned SINE_HIGH_W = SINE_W - SINE_LOW_W;
  localparam int unsigned HIGH_PROD_W = BETA_W + SINE_HIGH_W + 1;
  localparam int unsigned LOW_PROD_W = BETA_W + SINE_LOW_W + 1;
  localparam int unsigned CORR_PROD_W = BETA_W + SINE_W + 1;
  localparam int unsigned CORR_SHIFT = 18;
  localparam int unsigned QUAD_STAGES = 4;

  logic        [QUAD_FRAC_W-1:0] alpha;
  logic        [            1:0] quad_q          [QUAD_STAGES];
  logic        [    INDEX_W-1:0] coarse_q;
  logic        [    INDEX_W-1:0] cos_index;
  logic        [     SINE_W-1:0] rom_sin;
  logic        [     SINE_W-1:0] rom_cos;
  logic signed [FINE_PROD_W-1:0] fine_prod_q;
  logic        [     SINE_W-1:0] sin_q           [          3];
  logic        [     SINE_W-1:0] cos_q           [          3];
  logic signed [     BETA_W-1:0] beta_q;
  logic signed [HIGH_PROD_W-1:0] sin_high_q;
  logic signed [ LOW_PROD_W-1:0] sin_low_q;
  logic signed [HIGH_PROD_W-1:0] cos_high_q;
  logic signed [ LOW_PROD_W-1:0] cos_low_q;
  logic signed [CORR_PROD_W-1:0] sin_corr_prod_q;
  logic signed [CORR_PROD_W-1:0] cos_corr_prod_q;

  // Split into quadrant, table index and residual angle
  assign alpha = theta[QUAD_FRAC_W-1:0];

  always_ff @(posedge clk) begin
    quad_q[0]   <= theta[TONE_PHASE_W-1-:2];
    coarse_q    <= INDEX_W'(alpha[QUAD_FRAC_W-1:FINE_W]) + INDEX_W'(alpha[FINE_W-1]);
    fine_prod_q <= $signed(alpha[FINE_W-1:0]) * $signed({1'b0, TWO_PI});
  end

  // Look up the coarse sine and cosine, scale the residual to radians
  assign cos_index = QUARTER - coarse_q;

  mrs_sine_rom u_sin_rom (
    .index(coarse_q),
    .value(rom_sin)
  );

  mrs_sine_rom u_cos_rom (
    .index(cos_index),
    .value(rom_cos)
  );

  always_ff @(posedge clk) begin
    sin_q[0] <= rom_sin;
    cos_q[0] <= rom_cos;
    beta_q   <= BETA_W'((fine_prod_q + FINE_PROD_W'(1 << (BETA_SHIFT - 1))) >>> BETA_SHIFT);
  end

  // First-order correction, each product split at bit 8 of the table value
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

  // Carry the quadrant and table values along
  always_ff @(posedge clk) begin
    for (int stage = 1; stage < QUAD_STAGES; stage++) begin
      quad_q[stage] <= quad_q[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      sin_q[stage] <= sin_q[stage-1];
      cos_q[stage] <= cos_q[stage-1];
    end
  end

  // Round and apply the corrections. The rounding bit enters the same add, and
  // the caller registers the result.
  assign sn = $signed(
      {1'b0, sin_q[2]}
  ) + ROT_W'(sin_corr_prod_q >>> CORR_SHIFT) + ROT_W'($signed(
      {1'b0, sin_corr_prod_q[CORR_SHIFT-1]}
  ));
  assign cs = $signed(
      {1'b0, cos_q[2]}
  ) - ROT_W'(cos_corr_prod_q >>> CORR_SHIFT) - ROT_W'($signed(
      {1'b0, cos_corr_prod_q[CORR_SHIFT-1]}
  ));

  assign quad = quad_q[QUAD_STAGES-1];

endmodule
