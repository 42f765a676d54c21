// Self-test request and result checker

module mrs_ctrl_stt_chk
  import mrs_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               selftest_write,
  input logic               gen_pending,
  input logic               grant,
  input logic               req_generated,
  input logic [FRAME_W-1:0] stream_count,
  input logic               stt_valid,
  input logic               stt_failed,
  input logic [  IRQ_W-1:0] irq_status
);

  logic irq_selftest;
  assign irq_selftest = irq_status[IRQ_SELFTEST];

  // Pending from an accepted request until the generated admission, cleared by reset
  a_pending_reset :
  assert property (@(posedge clk) !rst_n |=> !gen_pending);
  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    selftest_write && !(grant && req_generated) |=> gen_pending);
  a_pending_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !gen_pending ##1 gen_pending |-> $past(selftest_write));
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_pending && !(grant && req_generated) |=> gen_pending);

  // One generated admission per request
  a_generated_pending :
  assert property (@(posedge clk) disable iff (!rst_n) grant && req_generated |-> gen_pending);
  a_generated_clears :
  assert property (@(posedge clk) disable iff (!rst_n) grant && req_generated |=> !gen_pending);

  // Stream count steps once per stream admission
  logic               known_q;
  logic [FRAME_W-1:0] expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    expected_q <= stream_count + FRAME_W'(grant && !req_generated);
  end

  a_stream_count_reset :
  assert property (@(posedge clk) !rst_n |=> stream_count == '0);
  a_stream_count :
  assert property (@(posedge clk) disable iff (!rst_n) known_q |-> stream_count == expected_q);

  // SELFTEST interrupt status with a failed result only
  a_selftest_irq_set :
  assert property (@(posedge clk) disable iff (!rst_n) stt_valid && stt_failed |=> irq_selftest);
  a_selftest_irq_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !irq_selftest ##1 irq_selftest |-> $past(stt_valid && stt_failed));

endmodule
