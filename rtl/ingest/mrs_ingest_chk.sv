// Ingest input owner checker

module mrs_ingest_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       s_axis_tvalid,
  input logic       s_axis_tready,
  input logic       generator_owns,
  input logic       gen_valid,
  input logic       gen_ready,
  input logic       gen_start,
  input logic       req,
  input logic       req_generated,
  input logic       grant,
  input logic       tone_req_valid,
  input logic       tone_req_slot,
  input logic [1:0] tone_add,
  input logic [1:0] generated
);

  logic granted_q;

  // Grants of generated requests, one cycle back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
    end else begin
      granted_q <= req && req_generated && grant;
    end
  end

  // Only the owner of the input passes beats
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s_axis_tvalid && s_axis_tready) |-> !generator_owns);
  a_gen_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_valid && gen_ready) |-> generator_owns);

  // One generator start for every grant of a generated request
  a_gen_start :
  assert property (@(posedge clk) disable iff (!rst_n) gen_start == granted_q);

  // Tone requests come only from frames with the tone on
  a_tone_on :
  assert property (@(posedge clk) disable iff (!rst_n) tone_req_valid |-> (tone_add[tone_req_slot] || generated[tone_req_slot]));

endmodule
