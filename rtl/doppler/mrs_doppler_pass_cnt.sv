// Doppler pass counter over range blocks and slot pairs

module mrs_doppler_pass_cnt
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   clear,
  input  logic                   advance,
  input  logic [BLOCK_CNT_W-1:0] blocks,
  input  logic [     PAIR_W-1:0] pairs,
  output logic [    BLOCK_W-1:0] block,
  output logic [     PAIR_W-1:0] pair,
  output logic                   half,
  output logic                   finished
);

  logic last_pair;
  logic last_block;

  assign last_pair  = (pair == pairs - PAIR_W'(1));
  assign last_block = (BLOCK_CNT_W'(block) == blocks - BLOCK_CNT_W'(1));

  // Pairs inside blocks; the buffer half alternates every pass
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      block    <= '0;
      pair     <= '0;
      half     <= 1'b0;
      finished <= 1'b0;
    end else if (advance && !finished) begin
      half <= !half;
      if (last_pair) begin
        pair <= '0;
        if (last_block) begin
          finished <= 1'b1;
        end else begin
          block <= block + 1'b1;
        end
      end else begin
        pair <= pair + 1'b1;
      end
    end
  end

endmodule
