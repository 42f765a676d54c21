// CA training sum

module mrs_cfar_ca
  import mrs_pkg::*;
#(
  localparam int unsigned TRAIN   = 32,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned LIN_W   = 42,
  localparam int unsigned SUM_W   = 47,
  localparam int unsigned LOW_W   = 24,
  localparam int unsigned HIGH_W  = SUM_W - LOW_W
) (
  input  logic               clk,
  input  logic [  NCI_W-1:0] train     [TRAIN],
  input  logic [  TRAIN-1:0] train_used,
  output logic [  SUM_W-1:0] sum,
  output logic [COUNT_W-1:0] count
);

  logic [  SUM_W-1:0] power        [TRAIN];
  logic [  SUM_W-1:0] tree_sum;
  logic [  SUM_W-1:0] tree_carry;
  logic [  SUM_W-1:0] save_sum_q;
  logic [  SUM_W-1:0] save_carry_q;
  logic [COUNT_W-1:0] count_q      [    2];
  logic [    LOW_W:0] low_q;
  logic [ HIGH_W-1:0] high_sum_q;
  logic [ HIGH_W-1:0] high_carry_q;
  logic [COUNT_W-1:0] used_count;

  // Decode the used cells to linear power
  for (genvar i = 0; i < TRAIN; i++) begin : g_decode
    logic [ NCI_MANT_W:0] significand;
    logic [NCI_EXP_W-1:0] shift;

    mrs_cfar_decode u_decode (
      .entry      (train[i]),
      .significand(significand),
      .shift      (shift)
    );

    assign power[i] = train_used[i] ? SUM_W'(LIN_W'(significand) << shift) : '0;
  end

  // Reduce to two rows
  mrs_cfar_csa #(
    .N(TRAIN),
    .W(SUM_W)
  ) u_csa (
    .operand(power),
    .sum    (tree_sum),
    .carry  (tree_carry)
  );

  // Count the used cells
  mrs_cfar_popcount u_count (
    .bits (train_used),
    .count(used_count)
  );

  // Add the rows in two halves over two stages
  always_ff @(posedge clk) begin
    save_sum_q   <= tree_sum;
    save_carry_q <= tree_carry;
    count_q[0]   <= used_count;

    low_q        <= {1'b0, save_sum_q[LOW_W-1:0]} + {1'b0, save_carry_q[LOW_W-1:0]};
    high_sum_q   <= save_sum_q[SUM_W-1:LOW_W];
    high_carry_q <= save_carry_q[SUM_W-1:LOW_W];
    count_q[1]   <= count_q[0];

    sum          <= {high_sum_q + high_carry_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]};
    count        <= count_q[1];
  end

endmodule
