// DML2 checker

module mrs_dml2_chk
  import mrs_pkg::*;
(
  input logic                                           clk,
  input logic                                           rst_n,
  input logic          [ DML_SLOTS-1:0]                 free_mask,
  input logic                                           alloc_valid,
  input logic                                           alloc_ready,
  input logic          [DML_SLOT_W-1:0]                 alloc_slot,
  input logic                                           wr_valid,
  input logic          [DML_SLOT_W-1:0]                 wr_slot,
  input logic                                           req_valid,
  input logic                                           req_ready,
  input logic          [DML_SLOT_W-1:0]                 req_slot,
  input logic                                           rel_valid,
  input logic          [DML_SLOT_W-1:0]                 rel_slot,
  input logic                                           start,
  input logic                                           run_ready,
  input logic                                           done,
  input logic          [DML_SLOT_W-1:0]                 done_slot,
  input logic                                           res_in_ready,
  input logic          [           1:0]                 in_flight,
  input logic          [           1:0]                 rd_valid,
  input logic          [           1:0][DML_SLOT_W-1:0] rd_slot,
  input logic          [           1:0][   STEER_W-1:0] rd_index,
  input logic                                           launch_even,
  input logic                                           launch_odd,
  input logic                                           stream_even,
  input logic                                           stream_odd,
  input logic                                           run,
  input mrs_dml2_res_t                                  result,
  input logic                                           tbl_wr,
  input logic          [  TBL_ID_W-1:0]                 tbl_id
);

  // Slots: offered only when free, returned only when held
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && alloc_ready |-> free_mask[alloc_slot]);
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !free_mask[wr_slot]);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !free_mask[req_slot]);
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> !free_mask[rel_slot]);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !free_mask[done_slot]);
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && done |-> rel_slot != done_slot);
  a_no_write_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid[0] && wr_valid |-> wr_slot != rd_slot[0]);
  a_no_write_queued_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid[1] && wr_valid |-> wr_slot != rd_slot[1]);

  // Queues never refuse: one request per slot, credits for results
  a_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_ready);
  a_run_room :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> run_ready);
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> res_in_ready);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'd2);

  // The two streams always read different banks
  a_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid[0] && rd_valid[1] |-> rd_index[0][5] != rd_index[1][5]);
  a_launch_even :
  assert property (@(posedge clk) disable iff (!rst_n) launch_even |-> !stream_even);
  a_launch_odd :
  assert property (@(posedge clk) disable iff (!rst_n) launch_odd |-> !stream_odd);

  // Pairs are reported in order
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> result.index_a < result.index_b);

  // Large tables change only while the unit is idle
  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr && (tbl_id == TBL_PAIR) |-> !run && in_flight == '0);

  // Fields that no check reads
  logic unused_fields;

  assign unused_fields = result.two;

endmodule
