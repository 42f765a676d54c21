// FIFO proof harness

module fifo_formal #(
  parameter int unsigned WIDTH = 4,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1),
  localparam int unsigned SEQ_W = CNT_W + 1
) (
  input logic             clk,
  input logic             reset,
  input logic             in_valid,
  input logic [WIDTH-1:0] in_data,
  input logic             out_ready,
  input logic             pick
);

  logic             init_q = 1'b1;
  logic             rst_n;
  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;
  logic [SEQ_W-1:0] in_seq_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic             tracked_q;
  logic [SEQ_W-1:0] tracked_seq_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [SEQ_W-1:0] tracked_ahead;
  logic [PTR_W-1:0] tracked_ptr;
  logic             tracked_pop;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Number every word in and out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      in_seq_q  <= in_seq_q + SEQ_W'(push);
      out_seq_q <= out_seq_q + SEQ_W'(pop);
    end
  end

  // Follow one word, picked by the solver, from push to pop
  assign tracked_ahead = tracked_seq_q - out_seq_q;
  assign tracked_pop   = tracked_q && pop && (tracked_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q && push && pick) begin
      tracked_q      <= 1'b1;
      tracked_seq_q  <= in_seq_q;
      tracked_data_q <= in_data;
    end else if (tracked_pop) begin
      tracked_q <= 1'b0;
    end
  end

  // Fill level matches the words in and out, and the handshakes follow it
  always @(posedge clk) begin
    if (rst_n) begin
      a_count_seq : assert (SEQ_W'(count) == in_seq_q - out_seq_q);
      a_count_max : assert (count <= CNT_W'(DEPTH));
      a_in_ready : assert (in_ready == (count != CNT_W'(DEPTH)));
      a_out_valid : assert (out_valid == (count != '0));
    end
  end

  // The tracked word stays queued and leaves unchanged at its own turn
  always @(posedge clk) begin
    if (rst_n) begin
      a_tracked_queued : assert (!tracked_q || (tracked_ahead < SEQ_W'(count)));
      a_tracked_data : assert (!tracked_pop || (out_data == tracked_data_q));
    end
  end

  // Pointer and storage invariants for the induction step
  assign tracked_ptr = PTR_W'((32'(u_fifo.rd_ptr) + 32'(tracked_ahead)) % DEPTH);

  always @(posedge clk) begin
    if (rst_n) begin
      a_ptr_range : assert ((32'(u_fifo.rd_ptr) < DEPTH) && (32'(u_fifo.wr_ptr) < DEPTH));
      a_ptr_gap : assert (32'(u_fifo.wr_ptr) == (32'(u_fifo.rd_ptr) + 32'(count)) % DEPTH);
      a_tracked_stored : assert (!tracked_q || (u_fifo.mem[tracked_ptr] == tracked_data_q));
    end
  end

endmodule
