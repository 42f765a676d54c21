// Pipelined signed multiplier

module mrs_dml_mul #(
  parameter  int unsigned A_W        = 18,
  parameter  int unsigned B_W        = 18,
  parameter  int unsigned LO_W       = B_W / 2,
  parameter  int unsigned SUM_STAGES = 1,
  localparam int unsigned P_W        = A_W + B_W
) (
  input  logic                  clk,
  input  logic signed [A_W-1:0] a,
  input  logic signed [B_W-1:0] b,
  output logic signed [P_W-1:0] p
);

  // Operands, two half products, then the sum in SUM_STAGES stages (1 or 2).
  // Splitting b keeps each partial product well inside one cycle.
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

  if (SUM_STAGES == 1) begin : g_sum_one
    // Sum half products
    always_ff @(posedge clk) begin
      p <= (P_W'(hi_q) <<< LO_W) + P_W'(lo_q);
    end
  end else begin : g_sum_two
    // The low LO_W bits of p are those of lo_q. Above them, the lower CUT_W
    // bits add first and pass their carry to the upper bits one stage later,
    // so no carry chain spans more than half of hi_q.
    localparam int unsigned CUT_W = HI_P_W / 2;
    localparam int unsigned UP_W = HI_P_W - CUT_W;
    localparam int unsigned LO_UP_W = LO_P_W - LO_W - CUT_W;

    logic        [   LO_W-1:0] low_q;
    logic        [    CUT_W:0] mid_q;
    logic signed [   UP_W-1:0] hi_up_q;
    logic signed [LO_UP_W-1:0] lo_up_q;

    // Add the lower bits
    always_ff @(posedge clk) begin
      low_q   <= lo_q[LO_W-1:0];
      mid_q   <= {1'b0, hi_q[CUT_W-1:0]} + {1'b0, lo_q[LO_W+CUT_W-1:LO_W]};
      hi_up_q <= hi_q[HI_P_W-1:CUT_W];
      lo_up_q <= lo_q[LO_P_W-1:LO_W+CUT_W];
    end

    // Add the upper bits with the carry
    always_ff @(posedge clk) begin
      p <= {hi_up_q + UP_W'(lo_up_q) + UP_W'(mid_q[CUT_W]), mid_q[CUT_W-1:0], low_q};
    end
  end

endmodule
