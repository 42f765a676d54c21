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

  logic        [        TAU_W-1:0] tau_ahead;
  logic        [     SPAN_LOG-1:0] offset;
  logic                            block_bit;
  logic        [TWIDDLE_IDX_W-1:0] index        [RAILS];
  logic        [TWIDDLE_IDX_W-1:0] index_q      [RAILS];
  logic signed [    TWIDDLE_W-1:0] rom_cos      [RAILS];
  logic signed [    TWIDDLE_W-1:0] rom_sin      [RAILS];
  logic signed [    TWIDDLE_W-1:0] twiddle_cos_q[RAILS];
  logic signed [    TWIDDLE_W-1:0] twiddle_sin_q[RAILS];
  logic signed [       DATA_W-1:0] round_i      [LANES] [RAILS];
  logic signed [       DATA_W-1:0] round_q      [LANES] [RAILS];
  logic                            round_sat    [LANES] [RAILS];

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

  // Rotate every sample, round and clamp
  mrs_doppler_round #(
    .COEF_W(TWIDDLE_W),
    .SHIFT (TWIDDLE_FRAC),
    .OUT_W (DATA_W)
  ) u_round (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tau   (in_tau),
    .in_data  (in_data),
    .coef_re  (twiddle_cos_q),
    .coef_im  (twiddle_sin_q),
    .out_valid(out_valid),
    .out_tau  (out_tau),
    .out_i    (round_i),
    .out_q    (round_q),
    .out_sat  (round_sat)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        out_data[lane][rail].i   = round_i[lane][rail];
        out_data[lane][rail].q   = round_q[lane][rail];
        out_data[lane][rail].sat = round_sat[lane][rail];
      end
    end
  end

endmodule
