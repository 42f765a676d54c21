// Velocity disambiguation harness properties for simulation

module vel_sva
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
#(
  parameter int unsigned DUE_W   = 45,
  parameter int unsigned WAIT_W  = 8,
  parameter int unsigned DONE_AT = 133
) (
  input logic               clk,
  input logic               rst_n,
  input logic               req_ready,
  input logic               res_valid,
  input logic [  DUE_W-1:0] due,
  input logic               dilation,
  input logic               waiting,
  input logic [ WAIT_W-1:0] wait_count,
  input logic               rd_en,
  input logic               wr_en,
  input logic               dilate_done,
  input logic               no_map,
  input logic               usable,
  input logic               tag_valid,
  input logic [FRAME_W-1:0] tag_frame,
  input logic [ ROWS_W-1:0] tag_rows,
  input logic               ref_valid,
  input logic [FRAME_W-1:0] ref_frame,
  input logic [FRAME_W-1:0] frame,
  input logic [ ROWS_W-1:0] rows
);

  // One result per request, on time and so in order
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);
  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == due[0]);

  // Pass order around the kept map
  a_no_ready_in_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_ready && dilation));
  a_read_outside_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && dilation));
  a_write_in_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en || dilation);
  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    dilate_done == (waiting && (wait_count == WAIT_W'(DONE_AT))));

  // Tag and usable map
  a_no_map :
  assert property (@(posedge clk) disable iff (!rst_n) no_map == !usable);
  a_tag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid == (ref_valid || dilate_done));
  a_tag_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_valid || (tag_frame == ref_frame));
  a_tag_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dilate_done || ((tag_frame == frame) && (tag_rows == rows)));

endmodule

bind vel_formal vel_sva #(
  .DUE_W  (DUE_W),
  .WAIT_W (WAIT_W),
  .DONE_AT(DONE_AT)
) u_sva (
  .clk        (clk),
  .rst_n      (rst_n),
  .req_ready  (vel.req_ready),
  .res_valid  (vel.res_valid),
  .due        (due_q),
  .dilation   (dilation),
  .waiting    (waiting),
  .wait_count (wait_q),
  .rd_en      (u_vel.rd_en),
  .wr_en      (u_vel.wr_en),
  .dilate_done(vel.dilate_done),
  .no_map     (vel.no_map),
  .usable     (usable_q),
  .tag_valid  (u_vel.tag_valid),
  .tag_frame  (u_vel.tag_frame),
  .tag_rows   (u_vel.tag_rows),
  .ref_valid  (ref_valid_q),
  .ref_frame  (ref_frame_q),
  .frame      (frame_q),
  .rows       (rows_q)
);
