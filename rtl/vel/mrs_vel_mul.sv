// Pipelined signed multiplier of velocity disambiguation

module mrs_vel_mul #(
  parameter  int unsigned A_W  = 17,
  parameter  int unsigned B_W  = 12,
  localparam int unsigned P_W  = A_W + B_W,
  localparam int unsigned LO_W = B_W / 2,
  localparam int unsigned HI_W = B_W - LO_W
) (
  input  logic                  clk,
  input  logic signed [A_W-1:0] a,
  input  logic signed [B_W-1:0] b,
  output logic signed [P_W-1:0] p
);

  localparam int unsigned HI_P_W = A_W + HI_W;
  localparam int unsigned LO_P_W = A_W + LO_W + 1;

  logic signed [  HI_W-1:0] b_hi;
  logic signed [    LO_W:0] b_lo;
  logic signed [HI_P_W-1:0] hi_q;
  logic signed [LO_P_W-1:0] lo_q;

  assign b_hi = b[B_W-1:LO_W];
  assign b_lo = {1'b0, b[LO_W-1:0]};

  // Form half products
  always_ff @(posedge clk) begin
    hi_q <= HI_P_W'(a) * HI_P_W'(b_hi);
    lo_q <= LO_P_W'(a) * LO_P_W'(b_lo);
  end

  // Sum half products
  always_ff @(posedge clk) begin
    p <= (P_W'(hi_q) <<< LO_W) + P_W'(lo_q);
  end

endmodule
