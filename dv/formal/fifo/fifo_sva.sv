// FIFO harness properties for simulation

module fifo_sva #(
  parameter int unsigned WIDTH = 4,
  parameter int unsigned DEPTH = 4,
  parameter int unsigned PTR_W = 2,
  parameter int unsigned CNT_W = 3,
  parameter int unsigned SEQ_W = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_ready,
  input logic             out_valid,
  input logic [WIDTH-1:0] out_data,
  input logic [CNT_W-1:0] count,
  input logic [SEQ_W-1:0] in_seq,
  input logic [SEQ_W-1:0] out_seq,
  input logic             tracked,
  input logic             tracked_pop,
  input logic [SEQ_W-1:0] tracked_ahead,
  input logic [WIDTH-1:0] tracked_data,
  input logic [PTR_W-1:0] rd_ptr,
  input logic [PTR_W-1:0] wr_ptr,
  input logic [WIDTH-1:0] tracked_word
);

  // Fill level matches the words in and out
  a_count_seq : assert property (@(posedge clk) disable iff (!rst_n)
    SEQ_W'(count) == in_seq - out_seq);
  a_count_max : assert property (@(posedge clk) disable iff (!rst_n)
    count <= CNT_W'(DEPTH));
  a_in_ready : assert property (@(posedge clk) disable iff (!rst_n)
    in_ready == (count != CNT_W'(DEPTH)));
  a_out_valid : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == (count != '0));

  // Tracked word stays queued and leaves unchanged at its turn
  a_tracked_queued : assert property (@(posedge clk) disable iff (!rst_n)
    tracked |-> tracked_ahead < SEQ_W'(count));
  a_tracked_data : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_pop |-> out_data == tracked_data);

  // Pointers and storage
  a_ptr_range : assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_ptr) < DEPTH && 32'(wr_ptr) < DEPTH);
  a_ptr_gap : assert property (@(posedge clk) disable iff (!rst_n)
    32'(wr_ptr) == (32'(rd_ptr) + 32'(count)) % DEPTH);
  a_tracked_stored : assert property (@(posedge clk) disable iff (!rst_n)
    tracked |-> tracked_word == tracked_data);

endmodule

bind fifo_formal fifo_sva #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH),
  .PTR_W(PTR_W),
  .CNT_W(CNT_W),
  .SEQ_W(SEQ_W)
) u_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .in_ready     (in_ready),
  .out_valid    (out_valid),
  .out_data     (out_data),
  .count        (count),
  .in_seq       (in_seq_q),
  .out_seq      (out_seq_q),
  .tracked      (tracked_q),
  .tracked_pop  (tracked_pop),
  .tracked_ahead(tracked_ahead),
  .tracked_data (tracked_data_q),
  .rd_ptr       (u_fifo.rd_ptr),
  .wr_ptr       (u_fifo.wr_ptr),
  .tracked_word (u_fifo.mem[tracked_ptr])
);
