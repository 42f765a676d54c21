// Ingest conditioning checker

module mrs_ingest_cond_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       out_push,
  input logic       out_in_ready,
  input logic       line_push,
  input logic       line_in_ready,
  input logic [3:0] in_flight,
  input logic [3:0] out_count,
  input logic       issue_sample,
  input logic [8:0] remaining
);

  // Samples and lines always find room
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);
  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> line_in_ready);
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (in_flight + out_count) <= 4'd8);

  // Never read past the end of a line
  a_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) issue_sample |-> (remaining != '0));

endmodule
