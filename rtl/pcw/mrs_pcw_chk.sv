// Writer frame checker

module mrs_pcw_chk (
  input logic clk,
  input logic rst_n,
  input logic idle,
  input logic records,
  input logic start,
  input logic done,
  input logic meta_ready,
  input logic bf_ready,
  input logic dml1_ready,
  input logic dml2_ready,
  input logic meta_valid,
  input logic meta_end,
  input logic meta_read_error,
  input logic meta_format_error
);

  // One frame at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // Results are taken only inside a frame, together with their detection
  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) meta_ready |-> records);
  a_take_together :
  assert property (@(posedge clk) disable iff (!rst_n) bf_ready |-> meta_ready && dml1_ready);
  a_dml2_with_dml1 :
  assert property (@(posedge clk) disable iff (!rst_n) dml2_ready |-> dml1_ready);

  // A snapshot format error is also a read error, and an end marker carries neither
  a_format_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid && meta_format_error |-> meta_read_error && !meta_end);

endmodule
