// Small map model in place of the CFAR datapath

// Scan with one read per cell, every cell evaluated, in row order. The proof
// runs with velocity disambiguation off, so no dilation scan is asked for
module mrs_cfar_scan
  import mrs_pkg::*;
#(
  localparam int unsigned REACH_W = 4,
  localparam int unsigned ROWS_W  = RANGE_W + 1,
  localparam int unsigned CELLS   = 6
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

  logic running_q;
  logic [RANGE_W-1:0] row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      row_q     <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      row_q     <= '0;
    end else if (running_q) begin
      running_q <= !last;
      row_q     <= row_q + 1'b1;
    end
  end

  assign rd_valid = running_q;
  assign rd_row   = row_q;
  assign rd_col   = '0;
  assign eval     = running_q;
  assign eval_col = '0;
  assign last     = running_q && (row_q == RANGE_W'(CELLS - 1));
  assign dilate_rd   = 1'b0;
  assign dilate_last = 1'b0;

endmodule

// Map without data, since the detector below decides each cell
module mrs_cfar_map
  import mrs_pkg::*;
#(
  localparam int unsigned ROLES = 23,
  localparam int unsigned ROWS_W = RANGE_W + 1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  wr,
  input  logic [NCI_ADDR_W-1:0] wr_addr,
  input  logic [     NCI_W-1:0] wr_data,
  input  logic                  rd_valid,
  input  logic [   RANGE_W-1:0] rd_row,
  input  logic [ DOPPLER_W-1:0] rd_col,
  input  logic [    ROWS_W-1:0] n_range,
  output logic [     NCI_W-1:0] role_data[ROLES]
);

  always_comb begin
    for (int i = 0; i < ROLES; i++) begin
      role_data[i] = '0;
    end
  end

endmodule

// Window as one cycle of delay for the cell tags
module mrs_cfar_window
  import mrs_pkg::*;
#(
  localparam int unsigned ROLES = 23,
  localparam int unsigned TRAIN = 32,
  localparam int unsigned NEIGHBOURS = 8,
  localparam int unsigned ROWS_W = RANGE_W + 1,
  localparam int unsigned GUARD_W = 2,
  localparam int unsigned TRAIN_W = 4
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [    ROWS_W-1:0] n_range,
  input  logic [   GUARD_W-1:0] guard_range,
  input  logic [   GUARD_W-1:0] guard_doppler,
  input  logic [   TRAIN_W-1:0] train_range,
  input  logic [   TRAIN_W-1:0] train_doppler,
  input  logic                  in_valid,
  input  logic                  in_eval,
  input  logic                  in_last,
  input  logic [   RANGE_W-1:0] in_row,
  input  logic [ DOPPLER_W-1:0] in_col,
  input  logic [     NCI_W-1:0] role_data       [ROLES],
  output logic                  out_eval,
  output logic                  out_last,
  output logic [   RANGE_W-1:0] out_row,
  output logic [ DOPPLER_W-1:0] out_col,
  output logic [     NCI_W-1:0] cell_entry,
  output logic [     NCI_W-1:0] neighbour       [NEIGHBOURS],
  output logic [NEIGHBOURS-1:0] neighbour_used,
  output logic [NEIGHBOURS-1:0] neighbour_strict,
  output logic [     NCI_W-1:0] train           [TRAIN],
  output logic [     TRAIN-1:0] train_used
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_eval <= 1'b0;
      out_last <= 1'b0;
    end else begin
      out_eval <= in_valid && in_eval;
      out_last <= in_valid && in_last;
    end
  end

  always_ff @(posedge clk) begin
    out_row <= in_row;
    out_col <= in_col;
  end

  always_comb begin
    cell_entry       = '0;
    neighbour_used   = '0;
    neighbour_strict = '0;
    train_used       = '0;
    for (int i = 0; i < NEIGHBOURS; i++) begin
      neighbour[i] = '0;
    end
    for (int i = 0; i < TRAIN; i++) begin
      train[i] = '0;
    end
  end

endmodule

module mrs_cfar_ca
  import mrs_pkg::*;
#(
  localparam int unsigned TRAIN   = 32,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned SUM_W   = 47
) (
  input  logic               clk,
  input  logic [  NCI_W-1:0] train     [TRAIN],
  input  logic [  TRAIN-1:0] train_used,
  output logic [  SUM_W-1:0] sum,
  output logic [COUNT_W-1:0] count
);

  assign sum   = '0;
  assign count = '0;

endmodule

module mrs_cfar_os
  import mrs_pkg::*;
#(
  localparam int unsigned TRAIN  = 32,
  localparam int unsigned RANK_W = 5
) (
  input  logic              clk,
  input  logic [RANK_W-1:0] rank,
  input  logic [ NCI_W-1:0] train     [TRAIN],
  input  logic [ TRAIN-1:0] train_used,
  output logic [ NCI_W-1:0] order_stat
);

  assign order_stat = '0;

endmodule

// Detector whose hit and SNR of each row come from the harness, which writes
// hit_table and snr_table through a hierarchical assignment
module mrs_cfar_detect
  import mrs_pkg::*;
#(
  localparam int unsigned NEIGHBOURS = 8,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned SUM_W = 47,
  localparam int unsigned SCALE_W = 16,
  localparam int unsigned CELLS = 6
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  os_mode,
  input  logic [   SCALE_W-1:0] scale,
  input  logic                  in_eval,
  input  logic                  in_last,
  input  logic [   RANGE_W-1:0] in_row,
  input  logic [ DOPPLER_W-1:0] in_col,
  input  logic [     NCI_W-1:0] cell_entry,
  input  logic [     NCI_W-1:0] neighbour       [NEIGHBOURS],
  input  logic [NEIGHBOURS-1:0] neighbour_used,
  input  logic [NEIGHBOURS-1:0] neighbour_strict,
  input  logic [     SUM_W-1:0] train_sum,
  input  logic [   COUNT_W-1:0] train_count,
  input  logic [     NCI_W-1:0] order_stat,
  output logic                  out_last,
  output logic                  out_hit,
  output mrs_det_t              out_det,
  output logic [     NCI_W-1:0] out_entry
);

  logic [CELLS-1:0]       hit_table;
  logic [CELLS*SNR_W-1:0] snr_table;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_last <= 1'b0;
      out_hit  <= 1'b0;
    end else begin
      out_last <= in_last;
      out_hit  <= in_eval && hit_table[in_row];
    end
  end

  always_ff @(posedge clk) begin
    out_det       <= '0;
    out_det.range <= in_row;
    out_det.snr   <= snr_table[in_row*SNR_W+:SNR_W];
    out_entry     <= '0;
  end

endmodule
