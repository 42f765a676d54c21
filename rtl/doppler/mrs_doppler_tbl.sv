// Doppler window and TDM phase-step tables

module mrs_doppler_tbl
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic           clk,
        mrs_tbl_if.unit tbl,

  // Window of loops tau and tau + 64
  input  logic                window_en,
  input  logic                window_set,
  input  logic [   TAU_W-1:0] window_tau,
  output logic [WINDOW_W-1:0] window    [RAILS],

  // Phase step of one slot
  input  logic               step_en,
  input  logic               step_set,
  input  logic [   TX_W-1:0] step_slot,
  output logic [PHASE_W-1:0] step
);

  localparam int unsigned WINDOW_DEPTH = 2 * HALF_POINTS;
  localparam int unsigned STEP_DEPTH = 2 * (1 << TX_W);

  logic in_window;
  logic in_step;

  assign in_window = tbl.wr && (tbl.id == TBL_DOPPLER_WINDOW)
                   && (tbl.index < TBL_INDEX_W'(FFT_POINTS));
  assign in_step = tbl.wr && (tbl.id == TBL_PHASE_STEP) && (tbl.index < TBL_INDEX_W'(N_TX_MAX));

  // Window, split by loop MSB so that both halves are read together
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_window
    mrs_ram_1r1w #(
      .DEPTH(WINDOW_DEPTH),
      .WIDTH(WINDOW_W)
    ) u_window (
      .clk  (clk),
      .we   (in_window && (tbl.index[TAU_W] == 1'(rail))),
      .waddr({tbl.set, tbl.index[TAU_W-1:0]}),
      .wdata(tbl.data[WINDOW_W-1:0]),
      .re   (window_en),
      .raddr({window_set, window_tau}),
      .rdata(window[rail])
    );
  end

  // Phase steps
  mrs_ram_1r1w #(
    .DEPTH(STEP_DEPTH),
    .WIDTH(PHASE_W)
  ) u_step (
    .clk  (clk),
    .we   (in_step),
    .waddr({tbl.set, tbl.index[TX_W-1:0]}),
    .wdata(tbl.data[PHASE_W-1:0]),
    .re   (step_en),
    .raddr({step_set, step_slot}),
    .rdata(step)
  );

endmodule
