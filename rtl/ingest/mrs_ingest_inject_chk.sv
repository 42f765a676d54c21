// Ingest tone injection checker

module mrs_ingest_inject_chk
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic tone_req_valid,
  input logic tone_sum_valid,
  input logic out_valid,
  input logic out_is_beat,
  input logic busy
);

  logic [TONE_LATENCY-1:0] asked_q;
  logic                    summed_q;

  // Requests in flight, and sums one cycle back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q  <= '0;
      summed_q <= 1'b0;
    end else begin
      asked_q  <= {asked_q[TONE_LATENCY-2:0], tone_req_valid};
      summed_q <= tone_sum_valid;
    end
  end

  // Sums come back exactly TONE_LATENCY cycles after their requests
  a_sum_timing :
  assert property (@(posedge clk) disable iff (!rst_n) tone_sum_valid == asked_q[TONE_LATENCY-1]);

  // Every beat leaves with its own sums
  a_sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_is_beat) == summed_q);

  // Nothing leaves an empty path
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> busy);

endmodule
