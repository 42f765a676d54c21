// OS rank selection

module mrs_cfar_os
  import mrs_pkg::*;
#(
  localparam int unsigned TRAIN   = 32,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned RANK_W  = 5,
  localparam int unsigned KEY_W   = NCI_W + 1
) (
  input  logic              clk,
  input  logic [RANK_W-1:0] rank,
  input  logic [ NCI_W-1:0] train     [TRAIN],
  input  logic [ TRAIN-1:0] train_used,
  output logic [ NCI_W-1:0] order_stat
);

  logic [  KEY_W-1:0]            key        [TRAIN];
  logic [  TRAIN-2:0][TRAIN-1:0] below;
  logic [  TRAIN-2:0][TRAIN-1:0] below_q;
  logic [  NCI_W-1:0]            train_q    [TRAIN];
  logic [COUNT_W-1:0]            used_count;
  logic [COUNT_W-1:0]            target;
  logic [COUNT_W-1:0]            target_q;
  logic [  TRAIN-1:0]            hit;
  logic [  NCI_W-1:0]            chosen;
  logic [  NCI_W-1:0]            chosen_q;

  // Unused cells sort above every used one
  for (genvar i = 0; i < TRAIN; i++) begin : g_key
    assign key[i] = {!train_used[i], train[i]};
  end

  // Pairwise order, ties broken by position
  always_comb begin
    below = '0;
    for (int i = 0; i < TRAIN - 1; i++) begin
      for (int j = i + 1; j < TRAIN; j++) begin
        below[i][j] = (key[j] < key[i]);
      end
    end
  end

  // Rank wanted: k clamped to 1 to n, counted from zero
  mrs_cfar_popcount u_used (
    .bits (train_used),
    .count(used_count)
  );

  always_comb begin
    if (rank == '0) begin
      target = '0;
    end else if (COUNT_W'(rank) > used_count) begin
      target = used_count - 1'b1;
    end else begin
      target = COUNT_W'(rank) - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    below_q  <= below;
    train_q  <= train;
    target_q <= target;
  end

  // Rank of each cell: cells before it in the order, and the one that matches
  for (genvar i = 0; i < TRAIN; i++) begin : g_rank
    logic [  TRAIN-1:0] ahead;
    logic [COUNT_W-1:0] position;

    for (genvar j = 0; j < TRAIN; j++) begin : g_pair
      if (j > i) begin : g_after
        assign ahead[j] = below_q[i][j];
      end else if (j < i) begin : g_before
        assign ahead[j] = !below_q[j][i];
      end else begin : g_self
        assign ahead[j] = 1'b0;
      end
    end

    mrs_cfar_popcount u_position (
      .bits (ahead),
      .count(position)
    );

    assign hit[i] = (position == target_q);
  end

  always_comb begin
    chosen = '0;
    for (int i = 0; i < TRAIN; i++) begin
      chosen = chosen | (hit[i] ? train_q[i] : '0);
    end
  end

  // Second register keeps the latency equal to the CA sum
  always_ff @(posedge clk) begin
    chosen_q   <= chosen;
    order_stat <= chosen_q;
  end

endmodule
