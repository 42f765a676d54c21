// Read client port checker

module mrs_mem_rd_port_chk
  import mrs_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      req_valid,
  input logic      req_ready,
  input mrs_mreq_t req,
  input logic      data_valid,
  input logic      data_last,
  input logic      beat_valid,
  input logic      cpl_valid,
  input logic      refuse_beat
);

  // The client holds its request until it is taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  // Every read beat belongs to an issued burst of this client
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> cpl_valid);

  // Error beats of a refused transfer never meet read data
  a_refuse_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && refuse_beat));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(data_valid));
  a_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> !$isunknown(data_last));

endmodule
