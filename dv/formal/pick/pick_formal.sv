// DDM rotation pick proof harness

module pick_formal
  import mrs_pkg::*;
#(
  parameter  int unsigned BITS_LOW = 2,
  parameter  int unsigned BITS_MID = 3,
  parameter  int unsigned BITS_HIGH = 2,
  parameter  int unsigned MID_AT = 16,
  parameter  int unsigned HIGH_AT = 31,
  localparam int unsigned ROWS_MAX = 4,
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned WAIT_W = 6,
  localparam int unsigned WIDE_W = 64
) (
  input logic                   clk,
  input logic                   reset,

  // Detection settings and band powers
  input logic                   start_choice,
  input logic [            1:0] rows_choice,
  input logic [            1:0] n_ddm_choice,
  input logic [ DDM_WEAK_W-1:0] weak_choice,
  input logic                   power_choice,
  input logic [   BITS_LOW-1:0] power_low,
  input logic [   BITS_MID-1:0] power_mid,
  input logic [  BITS_HIGH-1:0] power_high
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  logic                   start;
  logic [      ROW_W-1:0] rows_in;
  logic [      ROW_W-1:0] n_ddm_in;
  logic [      ROW_W-1:0] rows;
  logic [      ROW_W-1:0] n_ddm;
  logic [ DDM_WEAK_W-1:0] weak_factor;
  logic                   power_valid;
  logic [      ROW_W-1:0] power_row;
  logic                   power_last;
  logic [DDM_POWER_W-1:0] power_value;
  logic                   done;
  logic [      ROW_W-1:0] rotation;
  logic                   weak_rotation;

  logic                   busy_q;
  logic [      ROW_W-1:0] rows_q;
  logic [      ROW_W-1:0] n_ddm_q;
  logic [ DDM_WEAK_W-1:0] weak_q;
  logic [      ROW_W-1:0] next_row_q;
  logic                   waiting_q;
  logic [     WAIT_W-1:0] wait_q;
  logic [DDM_POWER_W-1:0] band_power_q[ROWS_MAX];

  mrs_snap_ddm_pick u_pick (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .rows         (rows),
    .n_ddm        (n_ddm),
    .weak_factor  (weak_factor),
    .power_valid  (power_valid),
    .power_row    (power_row),
    .power_last   (power_last),
    .power_value  (power_value),
    .done         (done),
    .rotation     (rotation),
    .weak_rotation(weak_rotation)
  );

  //--------------------------------------------------------------------------
  // Detection source

  // Pick M of 2 to 4 and N_ddm of 1 to M - 1
  assign rows_in  = (rows_choice == 2'd0) ? ROW_W'(2) : (rows_choice == 2'd1) ? ROW_W'(3)
                  : ROW_W'(4);
  assign n_ddm_in = ((n_ddm_choice == 2'd0) || (ROW_W'(n_ddm_choice) >= rows_in)) ? ROW_W'(1)
                  : ROW_W'(n_ddm_choice);

  // Start only while idle, and hold the settings until done
  assign start       = rst_n && !busy_q && start_choice;
  assign rows        = start ? rows_in : rows_q;
  assign n_ddm       = start ? n_ddm_in : n_ddm_q;
  assign weak_factor = start ? weak_choice : weak_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rows_q  <= rows_in;
      n_ddm_q <= n_ddm_in;
      weak_q  <= weak_choice;
    end
  end

  // Send the rows in order with free gaps
  assign power_valid = busy_q && (next_row_q < rows_q) && power_choice;
  assign power_row   = next_row_q;
  assign power_last  = (next_row_q == rows_q - 1'b1);

  // Place the free bits of a power. The proof leaves bits 1:0, 18:16 and
  // 32:31 free, which keeps the solver fast and still carries across the split
  // of the accumulators at bit 18.
  always_comb begin
    power_value                     = '0;
    power_value[BITS_LOW-1:0]       = power_low;
    power_value[MID_AT+:BITS_MID]   = power_mid;
    power_value[HIGH_AT+:BITS_HIGH] = power_high;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_row_q <= '0;
    end else if (power_valid) begin
      next_row_q <= next_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid) begin
      band_power_q[power_row[1:0]] <= power_value;
    end
  end

  // Count the cycles from the last power to done
  always_ff @(posedge clk) begin
    if (!rst_n || done) begin
      waiting_q <= 1'b0;
      wait_q    <= '0;
    end else if (power_valid && power_last) begin
      waiting_q <= 1'b1;
      wait_q    <= '0;
    end else if (waiting_q) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  //--------------------------------------------------------------------------
  // Expected rotation and weak flag

  logic [DDM_EMPTY_W-1:0] empty_power  [ROWS_MAX];
  logic [      ROW_W-1:0] expect_rotation;
  logic [DDM_EMPTY_W-1:0] least;
  logic [DDM_EMPTY_W-1:0] second_least;
  logic                   second_found;
  logic [     WIDE_W-1:0] scaled_second;
  logic [     WIDE_W-1:0] scaled_least;
  logic                   expect_weak;

  // S[c] over the bands N_ddm to M - 1 of rotation c
  always_comb begin
    int index;
    for (int c = 0; c < ROWS_MAX; c++) begin
      empty_power[c] = '0;
      for (int t = 0; t < ROWS_MAX; t++) begin
        index = (32'(c + t) >= 32'(rows_q)) ? c + t - 32'(rows_q) : c + t;
        if ((ROW_W'(t) >= n_ddm_q) && (ROW_W'(t) < rows_q)) begin
          empty_power[c] += DDM_EMPTY_W'(band_power_q[index[1:0]]);
        end
      end
    end
  end

  // Lowest c with the least S, then the least S of the others
  always_comb begin
    expect_rotation = '0;
    least           = empty_power[0];
    for (int c = 1; c < ROWS_MAX; c++) begin
      if ((ROW_W'(c) < rows_q) && (empty_power[c] < least)) begin
        expect_rotation = ROW_W'(c);
        least           = empty_power[c];
      end
    end
    second_found = 1'b0;
    second_least = '0;
    for (int c = 0; c < ROWS_MAX; c++) begin
      if ((ROW_W'(c) < rows_q) && (ROW_W'(c) != expect_rotation)
          && (!second_found || (empty_power[c] < second_least))) begin
        second_found = 1'b1;
        second_least = empty_power[c];
      end
    end
  end

  // Weak when S2 * 256 <= w * S1
  assign scaled_second = WIDE_W'(second_least) << DDM_WEAK_FRAC;
  assign scaled_least  = WIDE_W'(weak_q) * WIDE_W'(least);
  assign expect_weak   = scaled_second <= scaled_least;

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      a_done_expected : assert (!done || waiting_q);
      a_done_latency : assert (!waiting_q || (wait_q <= WAIT_W'(2 * rows_q + 6)));
      a_rotation : assert (!done || (rotation == expect_rotation));
      a_weak : assert (!done || (weak_rotation == expect_weak));
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step. The pick folds the rotations in one at
  // a time, and after k of them holds the best, second best and rotation of
  // the first k. The sums follow S[c] of the band powers sent so far.

  localparam logic [DDM_POWER_W-1:0] POWER_MASK = DDM_POWER_W'(
      ((64'd1 << BITS_LOW) - 1) | (((64'd1 << BITS_MID) - 1) << MID_AT)
      | (((64'd1 << BITS_HIGH) - 1) << HIGH_AT));

  logic [DDM_EMPTY_W-1:0] fold_best      [ROWS_MAX + 1];
  logic [DDM_EMPTY_W-1:0] fold_second    [ROWS_MAX + 1];
  logic [      ROW_W-1:0] fold_rotation  [ROWS_MAX + 1];
  logic [DDM_EMPTY_W-1:0] collect_sum;
  logic [      ROW_W-1:0] band;
  logic [      ROW_W-1:0] band_wrapped;
  logic [      ROW_W-1:0] leave_expect;
  logic [      ROW_W-1:0] folded;
  logic                   collect;
  logic                   resolve;
  logic                   compare;
  logic                   weak_step;
  logic                   idle;

  // Fold the rotations in order, as the pick does
  always_comb begin
    fold_best[0]     = '1;
    fold_second[0]   = '1;
    fold_rotation[0] = '0;
    for (int c = 0; c < ROWS_MAX; c++) begin
      fold_best[c+1]     = fold_best[c];
      fold_second[c+1]   = fold_second[c];
      fold_rotation[c+1] = fold_rotation[c];
      if (empty_power[c] < fold_best[c]) begin
        fold_best[c+1]     = empty_power[c];
        fold_second[c+1]   = fold_best[c];
        fold_rotation[c+1] = ROW_W'(c);
      end else if (empty_power[c] < fold_second[c]) begin
        fold_second[c+1] = empty_power[c];
      end
    end
  end

  // Sum of the empty bands sent so far
  always_comb begin
    collect_sum = '0;
    for (int t = 0; t < ROWS_MAX; t++) begin
      if ((ROW_W'(t) >= n_ddm_q) && (ROW_W'(t) < next_row_q)) begin
        collect_sum += DDM_EMPTY_W'(band_power_q[t]);
      end
    end
  end

  // Decode the pick state by its encoding, as the harness cannot name the enum
  assign idle      = (u_pick.state_q == 3'd0);
  assign collect   = (u_pick.state_q == 3'd1);
  assign resolve   = (u_pick.state_q == 3'd2);
  assign compare   = (u_pick.state_q == 3'd3);
  assign weak_step = (u_pick.state_q == 3'd4);

  assign band         = u_pick.band_q;
  assign band_wrapped = (band == rows_q) ? '0 : band;
  assign leave_expect = (band + n_ddm_q >= rows_q) ? band + n_ddm_q - rows_q : band + n_ddm_q;
  assign folded       = (resolve && (band != '0)) ? band - 1'b1 : weak_step || idle ? rows_q : band;

  always @(posedge clk) begin
    if (rst_n && !busy_q) begin
      a_idle : assert (idle && !done && !u_pick.compared_q && !waiting_q);
    end
    if (rst_n && busy_q) begin
      a_settings : assert ((rows_q >= 2) && (rows_q <= ROW_W'(ROWS_MAX)) && (n_ddm_q >= 1)
                           && (n_ddm_q < rows_q) && (u_pick.rows == rows_q));
      a_rows_sent : assert (next_row_q <= rows_q);
      a_collect : assert (collect == (next_row_q < rows_q));
      a_waiting : assert (waiting_q == (next_row_q == rows_q));
      a_done_idle : assert (done == idle);
      a_compared : assert (u_pick.compared_q == (resolve && (band != '0)));
      if (collect) begin
        a_collect_sum : assert (u_pick.empty_sum == collect_sum);
      end
      if (resolve || compare) begin
        a_band : assert ((band <= rows_q) && (!compare || (band < rows_q)));
        a_leave : assert (u_pick.leave_q == leave_expect);
        a_sum : assert (u_pick.empty_sum == empty_power[band_wrapped[1:0]]);
        a_wait_band : assert (wait_q == WAIT_W'(2 * band + (compare ? 1 : 0)));
      end
      if (compare) begin
        a_candidate : assert ((u_pick.cand_q == band)
                              && (u_pick.cand_sum_q == empty_power[band[1:0]]));
      end
      if (resolve && (band != '0)) begin
        a_candidate_done : assert ((u_pick.cand_q == band - 1'b1)
                                   && (u_pick.cand_sum_q == empty_power[folded[1:0]]));
        a_flags : assert ((u_pick.below_best == (u_pick.cand_sum_q < u_pick.best_q))
                          && (u_pick.below_second == (u_pick.cand_sum_q < u_pick.second_q)));
      end
      if (resolve || compare || weak_step || idle) begin
        a_fold : assert ((u_pick.best_q == fold_best[folded])
                         && (u_pick.second_q == fold_second[folded])
                         && (rotation == fold_rotation[folded]));
      end
      if (weak_step) begin
        a_wait_weak : assert (wait_q == WAIT_W'(2 * rows_q + 1) + WAIT_W'(u_pick.step_q));
      end
      if (idle) begin
        a_wait_done : assert (wait_q == WAIT_W'(2 * rows_q + 5));
      end
    end
  end

  for (genvar row = 0; row < ROWS_MAX; row++) begin : g_row
    always @(posedge clk) begin
      if (rst_n && busy_q && (ROW_W'(row) < next_row_q)) begin
        a_power_kept : assert (u_pick.power_q[row] == band_power_q[row]);
        a_power_bits : assert ((band_power_q[row] & ~POWER_MASK) == '0);
      end
    end
  end

endmodule
