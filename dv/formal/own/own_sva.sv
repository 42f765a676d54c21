// Ingest input ownership properties for simulation

module own_sva
  import mrs_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   owner,
  input logic                   s_axis_tvalid,
  input logic                   s_axis_tready,
  input logic                   stream_valid,
  input logic                   stream_ready,
  input logic                   generator_owns,
  input logic                   req,
  input logic                   req_generated,
  input logic                   grant,
  input logic                   slot,
  input logic                   gen_pending,
  input logic                   configured,
  input logic                   idle,
  input logic                   gen_start,
  input logic                   gen_slot,
  input logic                   gen_valid,
  input logic [AXIS_USER_W-1:0] gen_user,
  input logic                   gen_last,
  input logic [AXIS_USER_W:0]   expected_word,
  input logic                   gen_done,
  input logic                   line_abort
);

  // Stream held while the generator owns the input
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n) owner |-> !(s_axis_tvalid && s_axis_tready));
  a_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n) owner |-> !s_axis_tready);
  a_stream_kept :
  assert property (@(posedge clk) disable iff (!rst_n) owner |-> !(stream_valid && stream_ready));
  a_gen_owned :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> owner);

  // One generated frame per request
  a_gen_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req && grant && req_generated) |=> (gen_start && (gen_slot == $past(slot))));
  a_gen_start_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req && grant && req_generated) |=> !gen_start);
  a_req_pending :
  assert property (@(posedge clk) disable iff (!rst_n) req_generated |-> (req && gen_pending));
  a_req_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gen_pending && configured && idle) |-> req_generated);

  // Well-formed generated frame, never aborted
  a_gen_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_valid |-> ({gen_user, gen_last} == expected_word));
  a_gen_end :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> !gen_done);
  a_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n) owner |=> !line_abort);
  a_owner :
  assert property (@(posedge clk) disable iff (!rst_n) generator_owns == owner);

endmodule

bind own_formal own_sva u_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .owner         (owner_q),
  .s_axis_tvalid (s_axis_tvalid),
  .s_axis_tready (s_axis_tready),
  .stream_valid  (u_ingest.stream_valid),
  .stream_ready  (u_ingest.stream_ready),
  .generator_owns(u_ingest.generator_owns),
  .req           (acq.req),
  .req_generated (acq.req_generated),
  .grant         (acq.grant),
  .slot          (acq.slot),
  .gen_pending   (acq.gen_pending),
  .configured    (cfg.configured),
  .idle          (u_ingest.u_rx.state == STATE_IDLE),
  .gen_start     (tone.gen_start),
  .gen_slot      (tone.gen_slot),
  .gen_valid     (tone.gen_valid),
  .gen_user      (tone.gen_user),
  .gen_last      (tone.gen_last),
  .expected_word (beat_word(gen_pos_q, gen_first_q, geometry)),
  .gen_done      (gen_done_q),
  .line_abort    (evt.line_abort)
);
