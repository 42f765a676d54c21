// Doppler twiddle rotation after the second stage of a radix-2^2 pair

module mrs_doppler_tw
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned STAGE = 1
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   in_valid,
  input  logic       [TAU_W-1:0] in_tau,
  input  mrs_dlane_t             in_data,
  output logic                   out_valid,
  output logic       [TAU_W-1:0] out_tau,
  output mrs_dlane_t             out_data
);

  localparam int unsigned SPAN_LOG = FFT_STAGES - 1 - STAGE;
  localparam int unsigned INDEX_SHIFT = STAGE - 1;
  localparam int unsigned LOOKAHEAD = 2;
  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned LATENCY = MUL_LAT + 1;
  localparam int unsigned PROD_W = DATA_W + TWIDDLE_W + 1;

  logic        [        TAU_W-1:0] tau_ahead;
  logic        [     SPAN_LOG-1:0] offset;
  logic                            block_bit;
  logic        [TWIDDLE_IDX_W-1:0] index        [  RAILS];
  logic        [TWIDDLE_IDX_W-1:0] index_q      [  RAILS];
  logic signed [    TWIDDLE_W-1:0] rom_cos      [  RAILS];
  logic signed [    TWIDDLE_W-1:0] rom_sin      [  RAILS];
  logic signed [    TWIDDLE_W-1:0] twiddle_cos_q[  RAILS];
  logic signed [    TWIDDLE_W-1:0] twiddle_sin_q[  RAILS];
  logic signed [       PROD_W-1:0] prod_i       [  LANES] [RAILS];
  logic signed [       PROD_W-1:0] prod_q       [  LANES] [RAILS];
  logic        [      LATENCY-1:0] valid_delay;
  logic        [        TAU_W-1:0] tau_delay    [LATENCY];
  logic        [  LANES*RAILS-1:0] sat_delay    [MUL_LAT];

  // Twiddle index two samples ahead, so the table output meets its sample
  assign tau_ahead = in_tau + TAU_W'(LOOKAHEAD);
  assign offset    = tau_ahead[SPAN_LOG-1:0];
  assign block_bit = tau_ahead[SPAN_LOG];

  always_comb begin
    logic [TWIDDLE_IDX_W-1:0] upper_base;
    logic [TWIDDLE_IDX_W-1:0] lower_base;
    upper_base = block_bit ? TWIDDLE_IDX_W'(offset) : '0;
    lower_base = TWIDDLE_IDX_W'({offset, 1'b0}) + upper_base;
    index[0]   = upper_base << INDEX_SHIFT;
    index[1]   = lower_base << INDEX_SHIFT;
  end

  always_ff @(posedge clk) begin
    index_q <= index;
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rom
    mrs_doppler_twiddle_rom u_rom (
      .index    (index_q[rail]),
      .cos_value(rom_cos[rail]),
      .sin_value(rom_sin[rail])
    );
  end

  always_ff @(posedge clk) begin
    twiddle_cos_q <= rom_cos;
    twiddle_sin_q <= rom_sin;
  end

  // Rotate every sample
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      mrs_cmul #(
        .A_W(DATA_W),
        .B_W(TWIDDLE_W)
      ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(in_data[lane][rail].i),
        .a_im(in_data[lane][rail].q),
        .b_re(twiddle_cos_q[rail]),
        .b_im(twiddle_sin_q[rail]),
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

  // Round off the twiddle fraction and clamp
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        logic signed [PROD_W-1:0] rounded_i;
        logic signed [PROD_W-1:0] rounded_q;
        mrs_clamp_t               clamp_i;
        mrs_clamp_t               clamp_q;
        rounded_i = (prod_i[lane][rail] + PROD_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
        rounded_q = (prod_q[lane][rail] + PROD_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
        clamp_i   = clamp_data(48'(rounded_i));
        clamp_q   = clamp_data(48'(rounded_q));
        out_data[lane][rail].i <= clamp_i.value;
        out_data[lane][rail].q <= clamp_q.value;
        out_data[lane][rail].sat <= sat_delay[MUL_LAT-1][lane*RAILS+rail]
                                  | clamp_i.clamped | clamp_q.clamped;
      end
    end
  end

  assign out_valid = valid_delay[LATENCY-1];
  assign out_tau   = tau_delay[LATENCY-1];

endmodule
