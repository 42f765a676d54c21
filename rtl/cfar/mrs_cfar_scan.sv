// CFAR map scan

module mrs_cfar_scan
  import mrs_pkg::*;
#(
  localparam int unsigned REACH   = 11,
  localparam int unsigned REACH_W = 4,
  localparam int unsigned STEP_W  = 8,
  localparam int unsigned ROWS_W  = RANGE_W + 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 start,
  input  logic                 dilate,
  input  logic [   ROWS_W-1:0] n_range,
  input  logic [  REACH_W-1:0] reach,
  output logic                 rd_valid,
  output logic [  RANGE_W-1:0] rd_row,
  output logic [DOPPLER_W-1:0] rd_col,
  output logic                 eval,
  output logic [DOPPLER_W-1:0] eval_col,
  output logic                 last,
  output logic                 dilate_rd,
  output logic                 dilate_last
);

  logic                 active;
  logic                 dilating;
  logic [  RANGE_W-1:0] row;
  logic [DOPPLER_W-1:0] col;
  logic [   STEP_W-1:0] step;
  logic [   STEP_W-1:0] step_window;
  logic [   STEP_W-1:0] step_last;
  logic [   STEP_W-1:0] step_eval;
  logic [DOPPLER_W-1:0] col_window;
  logic [DOPPLER_W-1:0] col_first;
  logic [  RANGE_W-1:0] row_last;
  logic                 row_end;
  logic                 scan_end;

  // Row length, without the window in a dilation pass, and first evaluated step
  assign step_window = STEP_W'(N_DOPPLER + REACH - 1) + STEP_W'(reach);
  assign step_last   = dilating ? STEP_W'(N_DOPPLER - 1) : step_window;
  assign step_eval   = STEP_W'(REACH) + STEP_W'(reach);
  assign col_window  = DOPPLER_W'(0) - DOPPLER_W'(reach);
  assign col_first   = dilating ? '0 : col_window;
  assign row_last    = RANGE_W'(n_range - ROWS_W'(1));
  assign row_end     = (step == step_last);
  assign scan_end    = active && row_end && (row == row_last);

  // Step through rows and columns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      dilating <= 1'b0;
      row      <= '0;
      col      <= '0;
      step     <= '0;
    end else if (start) begin
      active   <= 1'b1;
      dilating <= dilate;
      row      <= '0;
      col      <= dilate ? '0 : col_window;
      step     <= '0;
    end else if (active) begin
      if (row_end) begin
        step <= '0;
        col  <= col_first;
        row  <= row + 1'b1;
        if (row == row_last) begin
          active <= 1'b0;
        end
      end else begin
        step <= step + 1'b1;
        col  <= col + 1'b1;
      end
    end
  end

  // Read and evaluation tags
  assign rd_valid    = active;
  assign rd_row      = row;
  assign rd_col      = col;
  assign eval        = active && !dilating && (step >= step_eval);
  assign eval_col    = col - DOPPLER_W'(REACH);
  assign last        = scan_end && !dilating;
  assign dilate_rd   = active && dilating;
  assign dilate_last = scan_end && dilating;

endmodule
