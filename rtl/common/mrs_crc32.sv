// CRC-32 over one beat per cycle

module mrs_crc32
  import mrs_pkg::*;
#(
  parameter int unsigned DATA_W = AXI_DATA_W,
  parameter int unsigned CHANNELS = 1,
  localparam int unsigned CHANNEL_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [ CHANNELS-1:0] clear,
  input  logic                 enable,
  input  logic [CHANNEL_W-1:0] channel,
  input  logic [   DATA_W-1:0] data,
  output logic [    SIG_W-1:0] crc    [CHANNELS]
);

  localparam logic [SIG_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [SIG_W-1:0] PRESET = '1;

  // Advance the register by one zero bit
  function automatic logic [SIG_W-1:0] zero_step(input logic [SIG_W-1:0] state);
    return (state >> 1) ^ (state[0] ? POLY : '0);
  endfunction

  // Data bits that feed each bit of a beat's contribution from a zero
  // register. Beat bit i is bit i mod 8 of byte i / 8, so the bits go in from
  // 0 upward as zlib takes them, and bit i is followed by DATA_W - 1 - i zeros.
  function automatic logic [SIG_W-1:0][DATA_W-1:0] data_taps();
    logic [SIG_W-1:0]             column;
    logic [SIG_W-1:0][DATA_W-1:0] taps;
    column = POLY;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      for (int row = 0; row < SIG_W; row++) begin
        taps[row][i] = column[row];
      end
      column = zero_step(column);
    end
    return taps;
  endfunction

  // Register bits that feed each bit after DATA_W zero bits
  function automatic logic [SIG_W-1:0][SIG_W-1:0] fold_taps();
    logic [SIG_W-1:0]            column;
    logic [SIG_W-1:0][SIG_W-1:0] taps;
    for (int k = 0; k < SIG_W; k++) begin
      column = SIG_W'(1) << k;
      for (int n = 0; n < DATA_W; n++) begin
        column = zero_step(column);
      end
      for (int row = 0; row < SIG_W; row++) begin
        taps[row][k] = column[row];
      end
    end
    return taps;
  endfunction

  localparam logic [SIG_W-1:0][DATA_W-1:0] DATA_TAPS = data_taps();
  localparam logic [SIG_W-1:0][SIG_W-1:0] FOLD_TAPS = fold_taps();

  logic [    SIG_W-1:0] contribution;
  logic [    SIG_W-1:0] contribution_q;
  logic                 valid_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic [ CHANNELS-1:0] clear_q;

  // Reduce the beat to its contribution
  for (genvar row = 0; row < SIG_W; row++) begin : g_reduce
    assign contribution[row] = ^(data & DATA_TAPS[row]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      clear_q <= '0;
    end else begin
      valid_q <= enable;
      clear_q <= clear;
    end
  end

  // Load the contribution every cycle, so that enable drives one flop only
  always_ff @(posedge clk) begin
    contribution_q <= contribution;
    channel_q      <= channel;
  end

  // Fold the contribution into its channel's register. The clear travels
  // with the beats, so a beat taken in the cycle of its channel's clear
  // starts the new signature.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic [SIG_W-1:0] state_q;
    logic [SIG_W-1:0] base;
    logic [SIG_W-1:0] folded;
    logic             hit;

    assign base = clear_q[c] ? PRESET : state_q;
    assign hit  = valid_q && (channel_q == CHANNEL_W'(c));

    for (genvar row = 0; row < SIG_W; row++) begin : g_fold
      assign folded[row] = ^(base & FOLD_TAPS[row]) ^ contribution_q[row];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q <= PRESET;
      end else begin
        state_q <= hit ? folded : base;
      end
    end

    assign crc[c] = ~state_q;
  end

endmodule
