// Ingest capture checker

module mrs_ingest_rx_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       beat_ready,
  input logic       req,
  input logic       grant,
  input logic       job_push,
  input logic       job_in_ready,
  input logic [2:0] jobs_pending,
  input logic [1:0] half_busy,
  input logic       release_valid,
  input logic       release_half,
  input logic       line_done,
  input logic       write_half,
  input logic       direct_valid,
  input logic       inject_valid,
  input logic       in_frame,
  input logic       generated,
  input logic       context_generated
);

  // Nothing is taken while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_ready);

  // Admission answers a request
  a_grant_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> req);

  // Jobs always find room, and the reservation never exceeds the queue
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_in_ready);
  a_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_pending <= 3'd4);

  // A line completes only into a free half, and only busy halves are released
  a_line_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) line_done |-> !half_busy[write_half]);
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> half_busy[release_half]);

  // The tone path never meets a beat that skips it
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct_valid && inject_valid));

  // The slot context agrees with the kind of request that was granted
  a_generated_context :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> (generated == context_generated));

endmodule
