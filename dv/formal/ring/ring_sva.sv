// Ring writer harness properties for simulation

module ring_sva
  import mrs_pkg::*;
#(
  parameter int unsigned ENTRY_W = 8
) (
  input logic               clk,
  input logic               rst_n,
  input logic               issue,
  input logic [       31:0] issued,
  input logic [       31:0] tail,
  input logic [       31:0] size,
  input logic               req_valid,
  input mrs_mreq_t          req,
  input logic               data_valid,
  input logic               data_last,
  input logic [ENTRY_W-1:0] data,
  input logic [       31:0] head,
  input logic [       31:0] responses,
  input logic               idle,
  input logic               tracked,
  input logic [       31:0] tracked_seq,
  input logic [ENTRY_W-1:0] tracked_entry,
  input logic               tracked_summary,
  input logic               tracked_req,
  input logic               tracked_data,
  input logic               tracked_rsp,
  input logic               rsp_error,
  input logic               summary_response,
  input logic               record_response,
  input logic               record_error
);

  // Entry k goes out only while k - tail is below the ring size, at slot k mod size
  a_room : assert property (@(posedge clk) disable iff (!rst_n) issue |-> issued - tail < size);
  a_slot : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_req |-> 32'(req.entry) == (tracked_seq & (size - 1)));
  a_data : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_data |-> data == tracked_entry);
  a_single_beat : assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_last);

  // Head counts answered entries in order and never passes one in flight
  a_head_count : assert property (@(posedge clk) disable iff (!rst_n) head == responses);
  a_head_behind : assert property (@(posedge clk) disable iff (!rst_n) issued - head <= size);
  a_head_tracked : assert property (@(posedge clk) disable iff (!rst_n)
    tracked |-> tracked_seq - head < 32'h8000_0000);
  a_idle : assert property (@(posedge clk) disable iff (!rst_n) idle == (issued == responses));

  // Each response reported as the kind of its own entry
  a_response_kind : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_rsp |-> summary_response == tracked_summary && record_response == !tracked_summary
                    && record_error == (rsp_error && !tracked_summary));

endmodule

bind ring_formal ring_sva #(
  .ENTRY_W(ENTRY_W)
) u_sva (
  .clk             (clk),
  .rst_n           (rst_n),
  .issue           (entry_ready),
  .issued          (issued_q),
  .tail            (tail_q),
  .size            (size),
  .req_valid       (ring_wr.req_valid),
  .req             (req),
  .data_valid      (ring_wr.data_valid),
  .data_last       (ring_wr.data_last),
  .data            (ring_wr.data[ENTRY_W-1:0]),
  .head            (head),
  .responses       (rsp_seq_q),
  .idle            (idle),
  .tracked         (tracked_q),
  .tracked_seq     (tracked_seq_q),
  .tracked_entry   (tracked_entry_q),
  .tracked_summary (tracked_summary_q),
  .tracked_req     (tracked_req),
  .tracked_data    (tracked_data),
  .tracked_rsp     (tracked_rsp),
  .rsp_error       (rsp_error),
  .summary_response(summary_response),
  .record_response (record_response),
  .record_error    (record_error)
);
