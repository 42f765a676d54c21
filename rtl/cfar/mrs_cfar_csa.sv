// Carry-save adder tree

module mrs_cfar_csa #(
  parameter int unsigned N = 32,
  parameter int unsigned W = 47
) (
  input  logic [W-1:0] operand[N],
  output logic [W-1:0] sum,
  output logic [W-1:0] carry
);

  // Operands left after a number of 3:2 levels
  function automatic int unsigned level_size(int unsigned level);
    int unsigned size;
    size = N;
    for (int unsigned l = 0; l < level; l++) begin
      size = (size / 3) * 2 + (size % 3);
    end
    return size;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (level_size(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // Level 0 holds the operands; each later level reduces three rows to two
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int unsigned SIZE = level_size(l);

    logic [W-1:0] row[SIZE];

    if (l == 0) begin : g_leaf
      for (genvar i = 0; i < N; i++) begin : g_operand
        assign row[i] = operand[i];
      end
    end else begin : g_reduce
      localparam int unsigned PREV = level_size(l - 1);
      localparam int unsigned GROUPS = PREV / 3;
      localparam int unsigned REST = PREV % 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] c;

        assign a          = g_level[l-1].row[3*g];
        assign b          = g_level[l-1].row[3*g+1];
        assign c          = g_level[l-1].row[3*g+2];
        assign row[2*g]   = a ^ b ^ c;
        assign row[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < REST; r++) begin : g_rest
        assign row[2*GROUPS+r] = g_level[l-1].row[3*GROUPS+r];
      end
    end
  end

  assign sum   = g_level[LEVELS].row[0];
  assign carry = g_level[LEVELS].row[1];

endmodule
