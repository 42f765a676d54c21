// Doppler 128-point FFT, two lanes of two samples per cycle

module mrs_doppler_fft
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned EARLY = 9
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic       [FFT_STAGES-1:0] shift,
  input  logic                        in_valid,
  input  logic       [     TAU_W-1:0] in_tau,
  input  mrs_dlane_t                  in_data,
  output logic                        early_valid,
  output logic                        out_valid,
  output logic       [     TAU_W-1:0] out_tau,
  output mrs_dlane_t                  out_data
);

  localparam int unsigned BF_LAT = 2;
  localparam int unsigned TW_LAT = 5;
  localparam int unsigned SHUFFLE_LAT = HALF_POINTS - 1;
  localparam int unsigned LATENCY = FFT_STAGES * BF_LAT + 3 * TW_LAT + SHUFFLE_LAT;
  localparam int unsigned EARLY_DELAY = LATENCY - EARLY;

  logic                         stage_valid [FFT_STAGES+1];
  logic       [      TAU_W-1:0] stage_tau   [FFT_STAGES+1];
  mrs_dlane_t                   stage_data  [FFT_STAGES+1];
  logic       [EARLY_DELAY-1:0] early_delay;

  assign stage_valid[0] = in_valid;
  assign stage_tau[0]   = in_tau;
  assign stage_data[0]  = in_data;

  for (genvar stage = 0; stage < FFT_STAGES; stage++) begin : g_stage
    localparam bit HAS_TWIDDLE = (stage % 2 == 1);
    localparam bit HAS_SHUFFLE = (stage < FFT_STAGES - 1);

    logic                   bf_valid;
    logic       [TAU_W-1:0] bf_tau;
    mrs_dlane_t             bf_data;
    logic                   tw_valid;
    logic       [TAU_W-1:0] tw_tau;
    mrs_dlane_t             tw_data;

    mrs_doppler_bf #(
      .STAGE(stage)
    ) u_bf (
      .clk      (clk),
      .rst_n    (rst_n),
      .shift_en (shift[stage]),
      .in_valid (stage_valid[stage]),
      .in_tau   (stage_tau[stage]),
      .in_data  (stage_data[stage]),
      .out_valid(bf_valid),
      .out_tau  (bf_tau),
      .out_data (bf_data)
    );

    if (HAS_TWIDDLE) begin : g_twiddle
      mrs_doppler_tw #(
        .STAGE(stage)
      ) u_tw (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bf_valid),
        .in_tau   (bf_tau),
        .in_data  (bf_data),
        .out_valid(tw_valid),
        .out_tau  (tw_tau),
        .out_data (tw_data)
      );
    end else begin : g_no_twiddle
      assign tw_valid = bf_valid;
      assign tw_tau   = bf_tau;
      assign tw_data  = bf_data;
    end

    if (HAS_SHUFFLE) begin : g_shuffle
      mrs_doppler_shuffle #(
        .DELAY(HALF_POINTS >> (stage + 1))
      ) u_shuffle (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tw_valid),
        .in_tau   (tw_tau),
        .in_data  (tw_data),
        .out_valid(stage_valid[stage+1]),
        .out_tau  (stage_tau[stage+1]),
        .out_data (stage_data[stage+1])
      );
    end else begin : g_no_shuffle
      assign stage_valid[stage+1] = tw_valid;
      assign stage_tau[stage+1]   = tw_tau;
      assign stage_data[stage+1]  = tw_data;
    end
  end

  // Announce each output window EARLY cycles ahead for the phase rotation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_delay <= '0;
    end else begin
      early_delay <= EARLY_DELAY'({early_delay, in_valid});
    end
  end

  assign early_valid = early_delay[EARLY_DELAY-1];
  assign out_valid   = stage_valid[FFT_STAGES];
  assign out_tau     = stage_tau[FFT_STAGES];
  assign out_data    = stage_data[FFT_STAGES];

endmodule
