// Range window multiply

module mrs_range_fft_window
  import mrs_pkg::*;
#(
  parameter  int unsigned DATA_W   = 24,
  localparam int unsigned WINDOW_W = 16
) (
  input  logic                         clk,
  input  logic                         en,
  input  mrs_cond_t                    in_sample,
  input  logic        [SAMP_IDX_W-1:0] in_index,
  input  logic                         table_set,
  input  logic                         table_we,
  input  logic                         table_write_set,
  input  logic        [SAMP_IDX_W-1:0] table_write_index,
  input  logic        [  WINDOW_W-1:0] table_write_data,
  output logic signed [    DATA_W-1:0] out_re,
  output logic signed [    DATA_W-1:0] out_im
);

  localparam int unsigned TABLE_DEPTH = 2 * N_SAMP_MAX;
  localparam int unsigned PRODUCT_W = COND_W + WINDOW_W + 1;
  localparam int unsigned DROP_BITS = 12;
  localparam int unsigned ROUND_W = PRODUCT_W - DROP_BITS;

  mrs_cond_t                   sample_q;
  logic        [ WINDOW_W-1:0] weight;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic signed [  ROUND_W-1:0] round_re;
  logic signed [  ROUND_W-1:0] round_im;

  // Window sets, read one cycle ahead of the multiply
  mrs_ram_1r1w #(
    .DEPTH(TABLE_DEPTH),
    .WIDTH(WINDOW_W)
  ) u_table (
    .clk  (clk),
    .we   (table_we),
    .waddr({table_write_set, table_write_index}),
    .wdata(table_write_data),
    .re   (en),
    .raddr({table_set, in_index}),
    .rdata(weight)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      sample_q <= in_sample;
    end
  end

  // Multiply by the unsigned weight
  always_ff @(posedge clk) begin
    if (en) begin
      product_re <= PRODUCT_W'(sample_q.i) * $signed({1'b0, weight});
      product_im <= PRODUCT_W'(sample_q.q) * $signed({1'b0, weight});
    end
  end

  // Keep four fraction bits, rounding half up
  assign round_re = ROUND_W'((product_re + PRODUCT_W'(2 ** (DROP_BITS - 1))) >>> DROP_BITS);
  assign round_im = ROUND_W'((product_im + PRODUCT_W'(2 ** (DROP_BITS - 1))) >>> DROP_BITS);

  always_ff @(posedge clk) begin
    if (en) begin
      out_re <= DATA_W'(round_re);
      out_im <= DATA_W'(round_im);
    end
  end

endmodule
