// AXI port guard checker

module mrs_mem_guard_chk
  import mrs_pkg::*;
#(
  parameter int unsigned READS_W  = 6,
  parameter int unsigned WRITES_W = 6
) (
  input logic                clk,
  input logic                axi_rst_n,
  input logic                hold,
  input logic                drain_q,
  input logic                idle,
  input logic                rst_n,
  input logic                ar_ready,
  input logic                aw_ready,
  input logic                w_ready,
  input logic                ar_load,
  input logic                aw_load,
  input logic                w_take,
  input logic                owed_space,
  input logic                w_fill,
  input logic                r_valid,
  input logic                b_valid,
  input logic [ READS_W-1:0] reads_q,
  input logic [WRITES_W-1:0] writes_q
);

  // Nothing passes from the block while it is held back
  a_drain_requests :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    drain_q |-> !ar_ready && !aw_ready && !w_ready);
  a_reset_requests :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    !rst_n |-> !ar_load && !aw_load && !w_take);
  a_hold_responses :
  assert property (@(posedge clk) disable iff (!axi_rst_n) hold |=> !r_valid && !b_valid);

  // A write burst reaches the port only with room to keep its length
  a_owed_room :
  assert property (@(posedge clk) disable iff (!axi_rst_n) aw_load |-> owed_space);

  // Filler beats only while held back
  a_fill_held :
  assert property (@(posedge clk) disable iff (!axi_rst_n) w_fill |-> hold);

  // The guard lets go once the block is out of reset and nothing is owed
  a_drain_ends :
  assert property (@(posedge clk) disable iff (!axi_rst_n) drain_q && idle && rst_n |=> !drain_q);

  // Counts stay within the engine's limits
  a_reads :
  assert property (@(posedge clk) disable iff (!axi_rst_n) reads_q <= READS_W'(MAX_RD_OUTSTANDING));
  a_writes :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    writes_q <= WRITES_W'(MAX_WR_OUTSTANDING));

endmodule
