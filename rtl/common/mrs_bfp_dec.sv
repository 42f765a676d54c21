// BFP block decoder

module mrs_bfp_dec
  import mrs_pkg::*;
#(
  parameter int unsigned TAG_W = 1
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       in_valid,
  output logic                       in_ready,
  input  mrs_bfp_block_t             in_block,
  input  logic           [TAG_W-1:0] in_tag,
  output logic                       out_valid,
  input  logic                       out_ready,
  output mrs_cplx16_t    [ N_RX-1:0] out_sample,
  output logic                       out_format_error,
  output logic           [TAG_W-1:0] out_tag
);

  localparam int unsigned PRODUCT_W = BFP_MANT_W + BFP_FRAC_W + 1;

  logic                        in_take;
  logic                        out_take;
  logic                        mul_ready;
  logic                        out_free;
  logic signed [PRODUCT_W-1:0] product         [N_RX][2];
  logic signed [ SAMPLE_W-1:0] sample          [N_RX][2];

  logic                        mul_valid;
  logic signed [PRODUCT_W-1:0] mul_product     [N_RX][2];
  logic        [BFP_EXP_W-1:0] mul_exp;
  logic                        mul_error;
  logic        [    TAG_W-1:0] mul_tag;
  logic                        unused_reserved;

  // Let each stage move when the one after it has room
  assign out_free = !out_valid || out_ready;
  assign mul_ready = !mul_valid || out_free;
  assign in_ready = mul_ready;
  assign in_take = in_valid && mul_ready;
  assign out_take = mul_valid && out_free;

  // Ignore the reserved bits on read
  assign unused_reserved = ^in_block.reserved;

  // Multiply each mantissa by d
  for (genvar x = 0; x < N_RX; x++) begin : g_mul
    mrs_bfp_dec_mul u_mul_i (
      .mant   (in_block.mant[x].i),
      .frac   (in_block.frac),
      .product(product[x][0])
    );

    mrs_bfp_dec_mul u_mul_q (
      .mant   (in_block.mant[x].q),
      .frac   (in_block.frac),
      .product(product[x][1])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else if (mul_ready) begin
      mul_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      mul_product <= product;
      mul_exp     <= in_block.exp;
      mul_error   <= (in_block.exp > BFP_EXP_W'(BFP_EXP_MAX));
      mul_tag     <= in_tag;
    end
  end

  // Scale, round and saturate
  for (genvar x = 0; x < N_RX; x++) begin : g_round
    for (genvar part = 0; part < 2; part++) begin : g_part
      mrs_bfp_dec_round u_round (
        .product(mul_product[x][part]),
        .exp    (mul_exp),
        .sample (sample[x][part])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      for (int x = 0; x < N_RX; x++) begin
        out_sample[x].i <= sample[x][0];
        out_sample[x].q <= sample[x][1];
      end
      out_format_error <= mul_error;
      out_tag          <= mul_tag;
    end
  end

endmodule
