// Adder tree of the scalar product

module mrs_dml_tree
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
#(
  parameter  int unsigned INPUTS = ROW_LEN,
  parameter  int unsigned SUM_W  = TREE_W,
  parameter  int unsigned SHIFT  = ROUND_SHIFT,
  localparam int unsigned LEVELS = $clog2(INPUTS)
) (
  input  logic                                     clk,
  input  logic          [INPUTS-1:0][CORDIC_W-1:0] in_i,
  input  logic          [INPUTS-1:0][CORDIC_W-1:0] in_q,
  output mrs_dml_prod_t                            r
);

  // One level per stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = INPUTS >> (level + 1);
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
  logic signed [SUM_W-1:0] total_i;
  logic signed [SUM_W-1:0] total_q;
  logic signed [SUM_W-1:0] half;

  assign total_i = g_level[LEVELS-1].sum_i[0];
  assign total_q = g_level[LEVELS-1].sum_q[0];
  assign half    = SUM_W'(1) <<< (SHIFT - 1);

  always_ff @(posedge clk) begin
    r.i <= DML_R_W'((total_i + half) >>> SHIFT);
    r.q <= DML_R_W'((total_q + half) >>> SHIFT);
  end

endmodule
