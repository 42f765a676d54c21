// Pipelined signed multiplier

module mrs_dml_mul #(
  parameter  int unsigned A_W  = 18,
  parameter  int unsigned B_W  = 18,
  parameter  int unsigned LO_W = B_W / 2,
  localparam int unsigned P_W  = A_W + B_W
) (
  input  logic                  clk,
  input  logic signed [A_W-1:0] a,
  input  logic signed [B_W-1:0] b,
  output logic signed [P_W-1:0] p
);

  // Three stages: operands, two half products, sum. Splitting b keeps each
  // partial product well inside one cycle.
  localparam int unsigned HI_W = B_W - LO_W;
  localparam int unsigned HI_P_W = A_W + HI_W;
  localparam int unsigned LO_P_W = A_W + LO_W + 1;

  logic signed [   A_W-1:0] a_q;
  logic signed [   B_W-1:0] b_q;
  logic signed [HI_P_W-1:0] hi_q;
  logic signed [LO_P_W-1:0] lo_q;
  logic signed [  HI_W-1:0] b_hi;
  logic signed [    LO_W:0] b_lo;

  assign b_hi = b_q[B_W-1:LO_W];
  assign b_lo = {1'b0, b_q[LO_W-1:0]};

  // Register operands
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
  end

  // Form half products
  always_ff @(posedge clk) begin
    hi_q <= HI_P_W'(a_q) * HI_P_W'(b_hi);
    lo_q <= LO_P_W'(a_q) * LO_P_W'(b_lo);
  end

  // Sum half products
  always_ff @(posedge clk) begin
    p <= (P_W'(hi_q) <<< LO_W) + P_W'(lo_q);
  end

endmodule
