// Adder tree of the scalar product

module mrs_dml_tree
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                      clk,
  input  logic          [ROW_LEN-1:0][CORDIC_W-1:0] in_i,
  input  logic          [ROW_LEN-1:0][CORDIC_W-1:0] in_q,
  output mrs_dml_prod_t                             r
);

  // One level per stage
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = ROW_LEN >> (level + 1);
    localparam int unsigned W = CORDIC_W + level + 1;

    logic signed [W-1:0] sum_i[COUNT];
    logic signed [W-1:0] sum_q[COUNT];

    for (genvar n = 0; n < COUNT; n++) begin : g_node
      if (level == 0) begin : g_leaf
        always_ff @(posedge clk) begin
          sum_i[n] <= W'(signed'(in_i[2*n])) + W'(signed'(in_i[2*n+1]));
          sum_q[n] <= W'(signed'(in_q[2*n])) + W'(signed'(in_q[2*n+1]));
        end
      end else begin : g_inner
        always_ff @(posedge clk) begin
          sum_i[n] <= W'(g_level[level-1].sum_i[2*n]) + W'(g_level[level-1].sum_i[2*n+1]);
          sum_q[n] <= W'(g_level[level-1].sum_q[2*n]) + W'(g_level[level-1].sum_q[2*n+1]);
        end
      end
    end
  end

  // Round to the product width
  logic signed [TREE_W-1:0] total_i;
  logic signed [TREE_W-1:0] total_q;
  logic signed [TREE_W-1:0] half;

  assign total_i = g_level[TREE_LEVELS-1].sum_i[0];
  assign total_q = g_level[TREE_LEVELS-1].sum_q[0];
  assign half    = TREE_W'(1) <<< (ROUND_SHIFT - 1);

  always_ff @(posedge clk) begin
    r.i <= DML_R_W'((total_i + half) >>> ROUND_SHIFT);
    r.q <= DML_R_W'((total_q + half) >>> ROUND_SHIFT);
  end

endmodule
