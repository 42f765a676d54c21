// CFAR cross window and neighbourhood

module mrs_cfar_window
  import mrs_pkg::*;
#(
  localparam int unsigned REACH = 11,
  localparam int unsigned ROLES = 2 * REACH + 1,
  localparam int unsigned SIDE = 8,
  localparam int unsigned TRAIN = 4 * SIDE,
  localparam int unsigned NEIGHBOURS = 8,
  localparam int unsigned ROW_SUM_W = 10,
  localparam int unsigned ROWS_W = RANGE_W + 1,
  localparam int unsigned GUARD_W = 2,
  localparam int unsigned TRAIN_W = 4
) (
  input logic clk,
  input logic rst_n,

  // Settings
  input logic [ ROWS_W-1:0] n_range,
  input logic [GUARD_W-1:0] guard_range,
  input logic [GUARD_W-1:0] guard_doppler,
  input logic [TRAIN_W-1:0] train_range,
  input logic [TRAIN_W-1:0] train_doppler,

  // Map rows and their tag
  input logic                 in_valid,
  input logic                 in_eval,
  input logic                 in_last,
  input logic [  RANGE_W-1:0] in_row,
  input logic [DOPPLER_W-1:0] in_col,
  input logic [    NCI_W-1:0] role_data[ROLES],

  // Cell under test, neighbours and training cells
  output logic                  out_eval,
  output logic                  out_last,
  output logic [   RANGE_W-1:0] out_row,
  output logic [ DOPPLER_W-1:0] out_col,
  output logic [     NCI_W-1:0] cell_entry,
  output logic [     NCI_W-1:0] neighbour       [NEIGHBOURS],
  output logic [NEIGHBOURS-1:0] neighbour_used,
  output logic [NEIGHBOURS-1:0] neighbour_strict,
  output logic [     NCI_W-1:0] train           [     TRAIN],
  output logic [     TRAIN-1:0] train_used
);

  localparam int unsigned CENTRE = REACH;
  localparam int unsigned ROW_UP = REACH - 1;
  localparam int unsigned ROW_DOWN = REACH + 1;

  logic [    NCI_W-1:0] centre_q        [ROLES-1];
  logic [    NCI_W-1:0] centre          [  ROLES];
  logic [    NCI_W-1:0] up_q            [      2];
  logic [    NCI_W-1:0] down_q          [      2];
  logic [    NCI_W-1:0] range_cell      [  ROLES];
  logic                 has_up;
  logic                 has_down;
  logic [    NCI_W-1:0] train_next      [  TRAIN];
  logic [    TRAIN-1:0] train_used_next;
  logic [ROW_SUM_W-1:0] distance        [   SIDE];
  logic [ROW_SUM_W-1:0] row_far         [   SIDE];

  // Centre row history; centre[i] is column in_col + REACH - i
  assign centre[0] = role_data[CENTRE];
  for (genvar i = 1; i < ROLES; i++) begin : g_centre
    assign centre[i] = centre_q[i-1];
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < ROLES - 1; i++) begin
        centre_q[i] <= centre[i];
      end
      up_q[0]   <= role_data[ROW_UP];
      up_q[1]   <= up_q[0];
      down_q[0] <= role_data[ROW_DOWN];
      down_q[1] <= down_q[0];
    end
  end

  // Range arm at the evaluated column; rows next to the centre come a column early
  always_comb begin
    for (int i = 0; i < ROLES; i++) begin
      range_cell[i] = role_data[i];
    end
    range_cell[ROW_UP]   = up_q[0];
    range_cell[ROW_DOWN] = down_q[0];
  end

  // Rows that exist beside the centre
  assign has_up   = (in_row != '0);
  assign has_down = ({1'b0, in_row} + ROWS_W'(1)) < n_range;

  // Register the window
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
    if (in_valid) begin
      out_row             <= in_row;
      out_col             <= in_col;
      cell_entry          <= centre[CENTRE];

      // Neighbours before and after in scan order
      neighbour[0]        <= up_q[1];
      neighbour[1]        <= up_q[0];
      neighbour[2]        <= role_data[ROW_UP];
      neighbour[3]        <= centre[CENTRE+1];
      neighbour[4]        <= centre[CENTRE-1];
      neighbour[5]        <= down_q[1];
      neighbour[6]        <= down_q[0];
      neighbour[7]        <= role_data[ROW_DOWN];
      neighbour_used      <= {{3{has_down}}, 2'b11, {3{has_up}}};
      neighbour_strict[0] <= 1'b1;
      neighbour_strict[1] <= 1'b1;
      neighbour_strict[2] <= 1'b1;
      neighbour_strict[3] <= (in_col != '0);
      neighbour_strict[4] <= (in_col == '1);
      neighbour_strict[5] <= 1'b0;
      neighbour_strict[6] <= 1'b0;
      neighbour_strict[7] <= 1'b0;

      train               <= train_next;
      train_used          <= train_used_next;
    end
  end

  // Training cells: Doppler above, Doppler below, range above, range below
  always_comb begin
    for (int s = 0; s < SIDE; s++) begin
      train_next[s]             = centre[CENTRE-1-s-int'(guard_doppler)];
      train_next[SIDE+s]        = centre[CENTRE+1+s+int'(guard_doppler)];
      train_next[2*SIDE+s]      = range_cell[CENTRE+1+s+int'(guard_range)];
      train_next[3*SIDE+s]      = range_cell[CENTRE-1-s-int'(guard_range)];

      distance[s]               = ROW_SUM_W'(guard_range) + ROW_SUM_W'(s + 1);
      row_far[s]                = ROW_SUM_W'(in_row) + distance[s];
      train_used_next[s]        = (s < int'(train_doppler));
      train_used_next[SIDE+s]   = (s < int'(train_doppler));
      train_used_next[2*SIDE+s] = (s < int'(train_range)) && (row_far[s] < ROW_SUM_W'(n_range));
      train_used_next[3*SIDE+s] = (s < int'(train_range)) && (distance[s] <= ROW_SUM_W'(in_row));
    end
  end

endmodule
