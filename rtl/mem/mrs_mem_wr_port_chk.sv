// Write client port checker

module mrs_mem_wr_port_chk
  import mrs_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       req_valid,
  input logic                       req_ready,
  input mrs_mreq_t                  req,
  input logic                       data_valid,
  input logic                       data_ready,
  input logic      [AXI_DATA_W-1:0] data,
  input logic                       data_last,
  input logic                       fill_last,
  input logic                       buffer_valid,
  input logic                       buffer_pop,
  input logic                       drop_beat,
  input logic                       drop_last,
  input logic                       resp_valid,
  input logic                       cpl_valid,
  input logic                       rsp_valid,
  input logic                       slot_push,
  input logic                       slot_space,
  input logic                       slot_valid,
  input logic                       sig_beat
);

  // The client holds its request and beats until they are taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid && !data_ready |=> data_valid && $stable(
      {data, data_last}
  ));

  // The client marks the last beat of each transfer
  a_data_last :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_last == fill_last);

  // The W channel only takes held beats, and never while beats are dropped
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_pop |-> buffer_valid);
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(buffer_pop && drop_beat));

  // Every response belongs to an issued burst, and never meets a refusal
  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> cpl_valid);
  a_refuse_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(resp_valid && drop_beat && drop_last));

  // Every beat that leaves a cube buffer knows the slot of its request, and
  // the slot queue never refuses a request
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_push |-> slot_space);
  a_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) sig_beat |-> slot_valid);

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rsp_valid));

endmodule
