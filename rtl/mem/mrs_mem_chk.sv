// Memory engine checker

module mrs_mem_chk
  import mrs_pkg::*;
#(
  parameter int unsigned N_READ = 2,
  parameter int unsigned N_WRITE = 3,
  parameter int unsigned OUTSTANDING_W = 6
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     owner_refused,
  input logic [OUTSTANDING_W-1:0] rd_outstanding,
  input logic [OUTSTANDING_W-1:0] wr_outstanding,
  input logic [       N_READ-1:0] rd_grant,
  input logic [      N_WRITE-1:0] wr_grant,
  input logic                     r_valid,
  input logic [     AXI_ID_W-1:0] r_id,
  input logic                     b_valid,
  input logic [     AXI_ID_W-1:0] b_id,
  input logic                     w_valid,
  input logic                     w_ready,
  input logic                     w_last,
  input logic                     axi_wlast
);

  // Tests that provoke refusals on purpose give +mrs_mem_refusal_expected
  bit refusal_expected;

  initial begin
    refusal_expected = $test$plusargs("mrs_mem_refusal_expected");
  end

  // A request for a buffer that its client does not own
  a_no_refusal :
  assert property (@(posedge clk) disable iff (!rst_n || refusal_expected) !owner_refused)
  else $error("memory request refused: the client does not own the buffer");

  // Bursts in flight stay within the limits
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_outstanding <= OUTSTANDING_W'(MAX_RD_OUTSTANDING));
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_outstanding <= OUTSTANDING_W'(MAX_WR_OUTSTANDING));

  // One grant at a time on each side
  a_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));
  a_write_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));

  // Responses carry the ID of a client on their side
  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid |-> r_id == ID_TILE_READ || r_id == ID_SNAP_READ);
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> b_id == ID_RC_WRITE || b_id == ID_DC_WRITE || b_id == ID_RING_WRITE);

  // The engine's burst ends agree with the lengths the guard keeps
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && w_ready |=> axi_wlast == $past(
      w_last
  ));

endmodule
