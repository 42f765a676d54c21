// Two-stage wide adder

module mrs_dml_wadd #(
  parameter int unsigned W = 37,
  parameter int unsigned LO_W = 19,
  parameter bit SUB = 1'b0
) (
  input  logic                clk,
  input  logic signed [W-1:0] a,
  input  logic signed [W-1:0] b,
  output logic signed [W-1:0] s
);

  // The low half adds in the first stage and its carry enters the high half in
  // the second, so no carry chain is longer than half the width.
  localparam int unsigned HI_W = W - LO_W;

  logic [W-1:0]    b_op;
  logic [LO_W:0]   lo_sum;
  logic [LO_W:0]   lo_q;
  logic [HI_W-1:0] a_hi_q;
  logic [HI_W-1:0] b_hi_q;

  assign b_op   = SUB ? ~b : b;
  assign lo_sum = {1'b0, a[LO_W-1:0]} + {1'b0, b_op[LO_W-1:0]} + (LO_W + 1)'(SUB);

  // Add low halves
  always_ff @(posedge clk) begin
    lo_q   <= lo_sum;
    a_hi_q <= a[W-1:LO_W];
    b_hi_q <= b_op[W-1:LO_W];
  end

  // Add high halves with the carry
  always_ff @(posedge clk) begin
    s <= {a_hi_q + b_hi_q + HI_W'(lo_q[LO_W]), lo_q[LO_W-1:0]};
  end

endmodule
