// Ring writer checker

module mrs_pcw_ring_chk
  import mrs_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       issue,
  input logic                       entry_summary,
  input logic      [          31:0] issued,
  input logic      [          31:0] head,
  input logic      [          31:0] ring_tail,
  input logic      [           4:0] ring_size_log,
  input logic                       req_valid,
  input logic                       req_ready,
  input mrs_mreq_t                  req,
  input logic                       data_valid,
  input logic                       data_ready,
  input logic      [AXI_DATA_W-1:0] data,
  input logic                       data_last,
  input logic                       rsp_valid
);

  // Request and data held until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
    req
  ));
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid && !data_ready |=> data_valid && $stable(
    data
  ));
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_last);

  // Entry k goes out only while k - tail is below the ring size
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> (issued - ring_tail) < (32'd1 << ring_size_log));
  a_entry_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> 32'(req.entry) < (32'd1 << ring_size_log));

  // Responses only for entries in flight, summary after every record answered
  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> issued != head);
  a_summary_alone :
  assert property (@(posedge clk) disable iff (!rst_n) issue && entry_summary |-> issued == head);

endmodule
