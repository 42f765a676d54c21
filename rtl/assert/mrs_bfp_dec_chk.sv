// BFP decoder checker

module mrs_bfp_dec_chk
  import mrs_pkg::*;
#(
  parameter  int unsigned TAG_W = 1,
  localparam int unsigned IN_W  = $bits(mrs_bfp_block_t) + TAG_W,
  localparam int unsigned OUT_W = N_RX * $bits(mrs_cplx16_t) + 1 + TAG_W
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    in_valid,
  input logic                    in_ready,
  input logic        [ IN_W-1:0] in_data,
  input logic                    out_valid,
  input logic                    out_ready,
  input logic        [OUT_W-1:0] out_data,
  input mrs_cplx16_t [ N_RX-1:0] out_sample,
  input logic                    out_format_error
);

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

  // A format error gives zero samples
  a_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_format_error |-> out_sample == '0);

endmodule
