// DDM rotation pick

module mrs_snap_ddm_pick
  import mrs_pkg::*;
#(
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned LOW_W = 18,
  localparam int unsigned HIGH_W = DDM_EMPTY_W - LOW_W,
  localparam int unsigned WEAK_SHIFT = DDM_WEAK_FRAC,
  localparam int unsigned CMP_W = DDM_EMPTY_W + DDM_WEAK_W + 1,
  localparam int unsigned LIMB_W = LOW_W,
  localparam int unsigned LOW_PROD_W = LOW_W + DDM_WEAK_W,
  localparam int unsigned HIGH_PROD_W = HIGH_W + DDM_WEAK_W,
  localparam int unsigned STEP_W = 2
) (
  input logic clk,
  input logic rst_n,

  // Detection settings, held from start to done
  input logic                  start,
  input logic [     ROW_W-1:0] rows,
  input logic [     ROW_W-1:0] n_ddm,
  input logic [DDM_WEAK_W-1:0] weak_factor,

  // Band power of each row in order
  input logic                   power_valid,
  input logic [      ROW_W-1:0] power_row,
  input logic                   power_last,
  input logic [DDM_POWER_W-1:0] power_value,

  output logic             done,
  output logic [ROW_W-1:0] rotation,
  output logic             weak_rotation
);

  typedef enum logic [2:0] {
    PICK_IDLE,
    PICK_COLLECT,
    PICK_RESOLVE,
    PICK_COMPARE,
    PICK_WEAK
  } pick_state_e;

  pick_state_e                          state_q;
  logic        [       DDM_POWER_W-1:0] power_q          [N_TX_MAX];
  logic        [             ROW_W-1:0] band_q;
  logic        [             ROW_W-1:0] leave_q;
  logic        [             ROW_W-1:0] leave_start;
  logic        [       DDM_POWER_W-1:0] enter_power;
  logic        [       DDM_POWER_W-1:0] leave_power;
  logic        [             ROW_W-1:0] cand_q;
  logic        [       DDM_EMPTY_W-1:0] cand_sum_q;
  logic        [       DDM_EMPTY_W-1:0] best_q;
  logic        [       DDM_EMPTY_W-1:0] second_q;
  logic                                 compared_q;
  logic                                 best_high_lt_q;
  logic                                 best_high_eq_q;
  logic                                 best_low_lt_q;
  logic                                 second_high_lt_q;
  logic                                 second_high_eq_q;
  logic                                 second_low_lt_q;
  logic                                 below_best;
  logic                                 below_second;
  logic                                 acc_en;
  logic                                 acc_clear;
  logic        [       DDM_EMPTY_W-1:0] acc_x;
  logic        [       DDM_EMPTY_W-1:0] acc_y;
  logic                                 acc_carry;
  logic        [       DDM_EMPTY_W-1:0] empty_sum;
  logic        [            STEP_W-1:0] step_q;
  logic        [             CMP_W-1:0] scaled_second;
  logic        [             CMP_W-1:0] minus_second;
  logic        [       HIGH_PROD_W-1:0] product_q;
  logic        [ LOW_PROD_W-LIMB_W-1:0] low_rest_q;
  logic        [HIGH_PROD_W-LIMB_W-1:0] high_rest_q;
  logic                                 low_carry_q;
  logic        [                   1:0] mid_carry_q;
  logic        [              LIMB_W:0] low_limb;
  logic        [            LIMB_W+1:0] mid_limb;
  logic        [            LIMB_W-1:0] top_limb;

  // Keep the power of each band
  always_ff @(posedge clk) begin
    if (power_valid) begin
      power_q[power_row] <= power_value;
    end
  end

  // Sequence: sum the empty bands of rotation 0 as the powers arrive, then
  // slide the window one band per resolve and compare pair, then test the
  // second best against the best.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PICK_IDLE;
      step_q  <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        PICK_IDLE: begin
          if (start) begin
            state_q <= PICK_COLLECT;
          end
        end
        PICK_COLLECT: begin
          if (power_valid && power_last) begin
            state_q <= PICK_RESOLVE;
          end
        end
        PICK_RESOLVE: begin
          state_q <= (band_q == rows) ? PICK_WEAK : PICK_COMPARE;
          step_q  <= '0;
        end
        PICK_COMPARE: begin
          state_q <= PICK_RESOLVE;
        end
        PICK_WEAK: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(3)) begin
            state_q <= PICK_IDLE;
            done    <= 1'b1;
          end
        end
        default: begin
          state_q <= PICK_IDLE;
        end
      endcase
    end
  end

  // Band that enters and band that leaves the empty window
  assign leave_start = (n_ddm < rows) ? n_ddm : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_q  <= '0;
      leave_q <= '0;
    end else if (state_q == PICK_COLLECT) begin
      band_q  <= '0;
      leave_q <= leave_start;
    end else if (state_q == PICK_COMPARE) begin
      band_q  <= band_q + 1'b1;
      leave_q <= (leave_q == rows - 1'b1) ? '0 : leave_q + 1'b1;
    end
  end

  // Read zero past the last band, which keeps the netlist defined
  assign enter_power = (band_q < ROW_W'(N_TX_MAX)) ? power_q[band_q] : '0;
  assign leave_power = (leave_q < ROW_W'(N_TX_MAX)) ? power_q[leave_q] : '0;

  // Empty-band sum: cleared at start, then rows n_ddm and up, then P[c] in and
  // P[c + n_ddm] out at each step
  always_comb begin
    acc_en    = 1'b0;
    acc_clear = 1'b0;
    acc_x     = '0;
    acc_y     = '0;
    acc_carry = 1'b0;
    if (start) begin
      acc_en    = 1'b1;
      acc_clear = 1'b1;
    end else if (state_q == PICK_COLLECT) begin
      acc_en = power_valid && (power_row >= n_ddm);
      acc_x  = DDM_EMPTY_W'(power_value);
    end else if (state_q == PICK_COMPARE) begin
      acc_en    = 1'b1;
      acc_x     = DDM_EMPTY_W'(enter_power);
      acc_y     = ~DDM_EMPTY_W'(leave_power);
      acc_carry = 1'b1;
    end
  end

  mrs_snap_ddm_acc #(
    .WIDTH(DDM_EMPTY_W),
    .LOW_W(LOW_W)
  ) u_empty (
    .clk     (clk),
    .en      (acc_en),
    .clear   (acc_clear),
    .x       (acc_x),
    .y       (acc_y),
    .z       ('0),
    .carry_in(acc_carry),
    .value   (empty_sum)
  );

  // Resolve the sum of the rotation
  always_ff @(posedge clk) begin
    if (state_q == PICK_RESOLVE) begin
      cand_q     <= band_q;
      cand_sum_q <= empty_sum;
    end
  end

  // Compare with the best and second best, each half on its own. The halves
  // are combined in the next resolve cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compared_q <= 1'b0;
    end else begin
      compared_q <= (state_q == PICK_COMPARE);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PICK_COMPARE) begin
      best_high_lt_q   <= cand_sum_q[DDM_EMPTY_W-1:LOW_W] < best_q[DDM_EMPTY_W-1:LOW_W];
      best_high_eq_q   <= cand_sum_q[DDM_EMPTY_W-1:LOW_W] == best_q[DDM_EMPTY_W-1:LOW_W];
      best_low_lt_q    <= cand_sum_q[LOW_W-1:0] < best_q[LOW_W-1:0];
      second_high_lt_q <= cand_sum_q[DDM_EMPTY_W-1:LOW_W] < second_q[DDM_EMPTY_W-1:LOW_W];
      second_high_eq_q <= cand_sum_q[DDM_EMPTY_W-1:LOW_W] == second_q[DDM_EMPTY_W-1:LOW_W];
      second_low_lt_q  <= cand_sum_q[LOW_W-1:0] < second_q[LOW_W-1:0];
    end
  end

  assign below_best   = best_high_lt_q || (best_high_eq_q && best_low_lt_q);
  assign below_second = second_high_lt_q || (second_high_eq_q && second_low_lt_q);

  // Keep the lowest rotation on a tie
  always_ff @(posedge clk) begin
    if (state_q == PICK_COLLECT) begin
      best_q   <= '1;
      second_q <= '1;
      rotation <= '0;
    end else if (compared_q) begin
      if (below_best) begin
        best_q   <= cand_sum_q;
        second_q <= best_q;
        rotation <= cand_q;
      end else if (below_second) begin
        second_q <= cand_sum_q;
      end
    end
  end

  // Weak test S2 * 256 <= w * S1, as the sign of w * S1 - S2 * 256 in three
  // limbs of 18 bits with a registered carry between them
  assign scaled_second = CMP_W'({second_q, WEAK_SHIFT'(0)});
  assign minus_second = ~scaled_second;

  assign low_limb = (LIMB_W + 1)'(product_q[LIMB_W-1:0]) + (LIMB_W + 1)'(minus_second[LIMB_W-1:0])
                  + (LIMB_W + 1)'(1);
  assign mid_limb = (LIMB_W + 2)'(low_rest_q) + (LIMB_W + 2)'(product_q[LIMB_W-1:0])
                  + (LIMB_W + 2)'(minus_second[2*LIMB_W-1:LIMB_W]) + (LIMB_W + 2)'(low_carry_q);
  assign top_limb = LIMB_W'(high_rest_q) + minus_second[CMP_W-1:2*LIMB_W] + LIMB_W'(mid_carry_q);

  always_ff @(posedge clk) begin
    if (state_q == PICK_WEAK) begin
      case (step_q)
        2'd0: begin
          product_q <= HIGH_PROD_W'(weak_factor * best_q[LOW_W-1:0]);
        end
        2'd1: begin
          low_carry_q <= low_limb[LIMB_W];
          low_rest_q  <= product_q[LOW_PROD_W-1:LIMB_W];
          product_q   <= HIGH_PROD_W'(weak_factor * best_q[DDM_EMPTY_W-1:LOW_W]);
        end
        2'd2: begin
          mid_carry_q <= 2'(mid_limb >> LIMB_W);
          high_rest_q <= product_q[HIGH_PROD_W-1:LIMB_W];
        end
        default: begin
          weak_rotation <= !top_limb[LIMB_W-1];
        end
      endcase
    end
  end

endmodule
