// Doppler rotation with rounding and clamp

module mrs_doppler_round
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned COEF_W = TWIDDLE_W,
  parameter int unsigned SHIFT  = TWIDDLE_FRAC,
  parameter int unsigned OUT_W  = DATA_W
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     in_valid,
  input  logic        [ TAU_W-1:0] in_tau,
  input  mrs_dlane_t               in_data,
  input  logic signed [COEF_W-1:0] coef_re  [RAILS],
  input  logic signed [COEF_W-1:0] coef_im  [RAILS],
  output logic                     out_valid,
  output logic        [ TAU_W-1:0] out_tau,
  output logic signed [ OUT_W-1:0] out_i    [LANES][RAILS],
  output logic signed [ OUT_W-1:0] out_q    [LANES][RAILS],
  output logic                     out_sat  [LANES][RAILS]
);

  localparam int unsigned COEF_LOW_W = 8;
  localparam int unsigned MUL_LAT = 4;
  localparam int unsigned LATENCY = MUL_LAT + 1;
  localparam int unsigned PROD_W = DATA_W + COEF_W + 1;
  localparam int unsigned ROUND_W = PROD_W - SHIFT + 1;
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [     PROD_W-1:0] prod_i      [  LANES] [RAILS];
  logic signed [     PROD_W-1:0] prod_q      [  LANES] [RAILS];
  logic        [LANES*RAILS-1:0] sat_delay   [MUL_LAT];
  logic        [    LATENCY-1:0] valid_delay;
  logic        [      TAU_W-1:0] tau_delay   [LATENCY];

  // Rotate every sample
  // The coefficient is split at bit 8 to keep every sum of the multiplier
  // within 32 bits, at the cost of a fourth multiplier stage.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      mrs_cmul #(
        .A_W    (DATA_W),
        .B_W    (COEF_W),
        .B_LOW_W(COEF_LOW_W)
      ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(in_data[lane][rail].i),
        .a_im(in_data[lane][rail].q),
        .b_re(coef_re[rail]),
        .b_im(coef_im[rail]),
        .p_re(prod_i[lane][rail]),
        .p_im(prod_q[lane][rail])
      );
    end
  end

  // Carry timing and saturation history past the multiplier
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        sat_delay[0][lane*RAILS+rail] <= in_data[lane][rail].sat;
      end
    end
    for (int stage = 1; stage < MUL_LAT; stage++) begin
      sat_delay[stage] <= sat_delay[stage-1];
    end
    tau_delay[0] <= in_tau;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tau_delay[stage] <= tau_delay[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= LATENCY'({valid_delay, in_valid});
    end
  end

  // Round off the coefficient fraction and clamp
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        logic signed [ROUND_W-1:0] rounded_i;
        logic signed [ROUND_W-1:0] rounded_q;
        logic                      high_i;
        logic                      low_i;
        logic                      high_q;
        logic                      low_q;
        // Add the rounding bit after the shift to keep the add to the kept bits
        rounded_i = ROUND_W'(prod_i[lane][rail] >>> SHIFT) + ROUND_W'(prod_i[lane][rail][SHIFT-1]);
        rounded_q = ROUND_W'(prod_q[lane][rail] >>> SHIFT) + ROUND_W'(prod_q[lane][rail][SHIFT-1]);
        high_i    = rounded_i > ROUND_W'(OUT_MAX);
        low_i     = rounded_i < ROUND_W'(OUT_MIN);
        high_q    = rounded_q > ROUND_W'(OUT_MAX);
        low_q     = rounded_q < ROUND_W'(OUT_MIN);
        if (high_i) begin
          out_i[lane][rail] <= OUT_MAX;
        end else if (low_i) begin
          out_i[lane][rail] <= OUT_MIN;
        end else begin
          out_i[lane][rail] <= OUT_W'(rounded_i);
        end
        if (high_q) begin
          out_q[lane][rail] <= OUT_MAX;
        end else if (low_q) begin
          out_q[lane][rail] <= OUT_MIN;
        end else begin
          out_q[lane][rail] <= OUT_W'(rounded_q);
        end
        out_sat[lane][rail] <= sat_delay[MUL_LAT-1][lane*RAILS+rail]
                             | high_i | low_i | high_q | low_q;
      end
    end
  end

  assign out_valid = valid_delay[LATENCY-1];
  assign out_tau   = tau_delay[LATENCY-1];

endmodule
