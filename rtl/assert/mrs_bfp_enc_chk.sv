// BFP encoder checker

module mrs_bfp_enc_chk
  import mrs_pkg::*;
#(
  parameter int unsigned LANES = 1,
  parameter int unsigned TAG_W = 1,
  parameter int unsigned DEPTH = 32,
  parameter int unsigned PTR_W = 5,
  parameter int unsigned BEAT_W = 4,
  parameter int unsigned MANT_WIDE_W = 19,
  localparam int unsigned SCALES = (BFP_EXP_MAX + 1) << BFP_FRAC_W,
  localparam int unsigned IN_W = LANES * $bits(mrs_cplx16_t) + TAG_W,
  localparam int unsigned OUT_W = $bits(mrs_bfp_block_t) + TAG_W
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             in_valid,
  input logic                             in_ready,
  input logic        [          IN_W-1:0] in_data,
  input logic                             out_valid,
  input logic                             out_ready,
  input logic        [         OUT_W-1:0] out_data,
  input logic                             advance,
  input logic                             accept,
  input logic        [         PTR_W-1:0] wr_ptr,
  input logic                             read_now,
  input logic        [         PTR_W-1:0] rd_ptr,
  input logic        [        BEAT_W-1:0] rd_beat,
  input logic                             block_done,
  input logic        [        SCALES-1:0] fits,
  input logic                             scale_valid,
  input logic                             mul_valid,
  input logic signed [   MANT_WIDE_W-1:0] mant_wide   [LANES][2],
  input logic        [     BFP_EXP_W-1:0] out_exp,
  input logic        [    BFP_FRAC_W-1:0] out_frac,
  input logic        [BFP_RESERVED_W-1:0] out_reserved
);

  localparam logic signed [MANT_WIDE_W-1:0] MANT_MAX = MANT_WIDE_W'((1 << (BFP_MANT_W - 1)) - 1);
  localparam logic signed [MANT_WIDE_W-1:0] MANT_MIN = -MANT_WIDE_W'(1 << (BFP_MANT_W - 1));

  logic             mant_in_range;
  logic [DEPTH-1:0] pending;
  logic             unused_frac;

  assign unused_frac = ^out_frac;

  // Handshakes on both sides
  mrs_hs_chk #(
    .W(IN_W)
  ) u_in_hs_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
  );

  mrs_hs_chk #(
    .W(OUT_W)
  ) u_out_hs_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
  );

  // Every rounded component fits the mantissa without a clamp
  always_comb begin
    mant_in_range = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        if ((mant_wide[lane][part] > MANT_MAX) || (mant_wide[lane][part] < MANT_MIN)) begin
          mant_in_range = 1'b0;
        end
      end
    end
  end

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n) mul_valid |-> mant_in_range);

  // Blocks carry a legal exponent and zero reserved bits
  a_exp_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_exp <= BFP_EXP_W'(BFP_EXP_MAX));
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_reserved == '0);

  // The bound results form a thermometer that ends with the largest scale
  a_fits_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_done |-> fits[SCALES-1] && ((fits << 1) & ~fits) == '0);

  // A new scale never arrives in the middle of a block's read
  a_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid |-> rd_beat == '0);

  // Track which store slots hold a beat not yet read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (advance && read_now) begin
        pending[rd_ptr] <= 1'b0;
      end
      if (accept) begin
        pending[wr_ptr] <= 1'b1;
      end
    end
  end

  // Beats are read only once written, and never overwritten before their read
  a_read_pending :
  assert property (@(posedge clk) disable iff (!rst_n) advance && read_now |-> pending[rd_ptr]);
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && pending[wr_ptr] |-> advance && read_now && rd_ptr == wr_ptr);

endmodule
