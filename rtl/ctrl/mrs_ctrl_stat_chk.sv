// Format error status checker

module mrs_ctrl_stat_chk
  import mrs_pkg::*;
  import mrs_ctrl_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input logic             admit,
  input logic             admit_slot,
  input logic             tile_format_error,
  input logic             tile_format_error_slot,
  input logic             snap_format_error,
  input logic [CNT_W-1:0] format_errors,
  input logic [ERR_W-1:0] err_status,
  input logic [      1:0] fstat_format_error
);

  logic             known_q;
  logic [CNT_W-1:0] expected_q;
  logic             tile_q;
  logic             tile_slot_q;
  logic             clear_q;
  logic             clear_slot_q;

  // Expected count and slot flags of the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= 1'b0;
      tile_q  <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      known_q <= 1'b1;
      tile_q  <= tile_format_error;
      clear_q <= admit && !(tile_format_error && (tile_format_error_slot == admit_slot));
    end
  end

  always_ff @(posedge clk) begin
    expected_q   <= format_errors + CNT_W'(tile_format_error) + CNT_W'(snap_format_error);
    tile_slot_q  <= tile_format_error_slot;
    clear_slot_q <= admit_slot;
  end

  // The counter takes both sources of a cycle
  a_format_count :
  assert property (@(posedge clk) disable iff (!rst_n) known_q |-> format_errors == expected_q);

  // Either source sets ERR_STATUS.FORMAT
  a_format_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    tile_format_error || snap_format_error |=> err_status[ERR_FORMAT]);

  // A tile format error marks its slot until the next admission to that slot
  a_format_fstat :
  assert property (@(posedge clk) disable iff (!rst_n) tile_q |-> fstat_format_error[tile_slot_q]);
  a_format_fstat_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_q |-> !fstat_format_error[clear_slot_q]);

endmodule
