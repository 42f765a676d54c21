// W beats in write address order

module mrs_mem_wdata
  import mrs_pkg::*;
#(
  parameter int unsigned N = 3,
  parameter int unsigned DEPTH = 8,
  localparam int unsigned SEL_W = $clog2(N)
) (
  input logic clk,
  input logic rst_n,

  // Granted bursts in address order
  input  logic                 order_valid,
  output logic                 order_ready,
  input  logic [    SEL_W-1:0] order_client,
  input  logic [AXI_LEN_W-1:0] order_len,

  // Client buffers
  input  logic [AXI_DATA_W-1:0] buffer_data[N],
  output logic [         N-1:0] buffer_pop,

  // To the port guard
  output logic                  w_valid,
  input  logic                  w_ready,
  output logic [AXI_DATA_W-1:0] w_data,
  output logic                  w_last
);

  localparam int unsigned ORDER_W = SEL_W + AXI_LEN_W;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [SEL_W-1:0]     client;
    logic [AXI_LEN_W-1:0] len;
  } order_t;

  order_t                 order_in;
  order_t                 head;
  logic   [  ORDER_W-1:0] head_bits;
  logic                   head_valid;
  logic                   beat_out;
  logic   [    CNT_W-1:0] order_count;
  logic   [AXI_LEN_W-1:0] beat_q;
  logic                   unused_count;

  // Queue granted bursts
  assign order_in.client = order_client;
  assign order_in.len    = order_len;

  mrs_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(DEPTH)
  ) u_order_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (order_valid),
    .in_ready (order_ready),
    .in_data  (order_in),
    .out_valid(head_valid),
    .out_ready(beat_out && w_last),
    .out_data (head_bits),
    .count    (order_count)
  );

  assign head         = order_t'(head_bits);
  assign unused_count = ^order_count;

  // Send the oldest burst from its client's buffer, which holds it whole
  assign w_valid  = head_valid;
  assign w_last   = (beat_q == head.len);
  assign beat_out = w_valid && w_ready;

  always_comb begin
    w_data     = '0;
    buffer_pop = '0;
    for (int i = 0; i < N; i++) begin
      if (head.client == SEL_W'(i)) begin
        w_data        = buffer_data[i];
        buffer_pop[i] = beat_out;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_out) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

endmodule
