// Elevation pair engine cover points

module mrs_dmle_pairs_cover #(
  parameter int unsigned LANES = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic [LANES-1:0] pair,
  input logic [LANES-1:0] zero_gain
);

  // A lane evaluates a pair whose table entry is degenerate (g = 0)
  dmle_degenerate_pair_read: cover property (@(posedge clk) disable iff (!rst_n)
    (pair & zero_gain) != '0);

endmodule
