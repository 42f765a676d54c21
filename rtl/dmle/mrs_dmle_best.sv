// Best elevation pair

module mrs_dmle_best
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  mrs_dmle_ctl_t [  EL_LANES-1:0]             cost_ctl,
  input  logic          [  EL_LANES-1:0][COST_W-1:0] cost,
  output logic                                       best_valid,
  output logic          [    COST_W-1:0]             best_cost,
  output logic          [EL_STEER_W-1:0]             best_low,
  output logic          [EL_STEER_W-1:0]             best_high
);

  typedef struct packed {
    logic                   valid;
    logic [COST_W-1:0]      cost;
    logic [EL_STEER_W-1:0]  row;
    logic [EL_OFFSET_W-1:0] offset;
  } best_t;

  // Lane k closes one cycle after lane k - 1, and the chain carries the best
  // of the lanes before it
  best_t chain[EL_LANES+1];

  assign chain[0] = '0;

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane
    best_t own;
    logic  pair;
    logic  last;
    logic  better;
    logic  take_own;

    assign pair   = cost_ctl[k].pair;
    assign last   = cost_ctl[k].last;
    assign better = !own.valid || (cost[k] > own.cost);

    // Keep the lane's best. Pairs arrive in row and offset order, so an equal
    // cost keeps the earlier pair.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own.valid <= 1'b0;
      end else if (last) begin
        own.valid <= 1'b0;
      end else if (pair && better) begin
        own.valid <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (pair && better) begin
        own.cost   <= cost[k];
        own.row    <= {cost_ctl[k].round, EL_LANE_W'(k)};
        own.offset <= cost_ctl[k].offset;
      end
    end

    // Merge with the lanes before, keeping the lower row on an equal cost
    assign take_own = own.valid && (!chain[k].valid || (own.cost > chain[k].cost)
                   || ((own.cost == chain[k].cost) && (own.row < chain[k].row)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chain[k+1].valid <= 1'b0;
      end else if (last) begin
        chain[k+1].valid <= own.valid || chain[k].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (last) begin
        chain[k+1].cost   <= take_own ? own.cost : chain[k].cost;
        chain[k+1].row    <= take_own ? own.row : chain[k].row;
        chain[k+1].offset <= take_own ? own.offset : chain[k].offset;
      end
    end
  end

  // Order the winning pair
  best_t                  final_best;
  logic                   final_done;
  logic  [EL_STEER_W-1:0] column;

  assign final_best = chain[EL_LANES];
  assign column     = final_best.row + EL_STEER_W'(final_best.offset) + EL_STEER_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_done <= 1'b0;
      best_valid <= 1'b0;
    end else begin
      final_done <= cost_ctl[EL_LANES-1].last;
      best_valid <= final_done;
    end
  end

  always_ff @(posedge clk) begin
    if (final_done) begin
      best_cost <= final_best.cost;
      best_low  <= (column < final_best.row) ? column : final_best.row;
      best_high <= (column < final_best.row) ? final_best.row : column;
    end
  end

  // Every detection has pairs, so the final entry is always valid
  logic unused_valid;

  assign unused_valid = &{1'b0, final_best.valid};

endmodule
