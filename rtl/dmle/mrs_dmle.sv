// Elevation DML unit

module mrs_dmle
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_tbl_if.unit      tbl,
        mrs_stage_if.monitor angle_stage,
        mrs_hs_if.sink       elem,
        mrs_hs_if.source     res
);

  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned R_DELAY = 3 + N_MICRO + EL_TREE_LEVELS + 1;
  localparam int unsigned P_DELAY = R_DELAY + POWER_LAT;
  localparam int unsigned DECIDE_LAT = 4;
  localparam int unsigned SHIFT_W = 4;

  // Frame context, registered from the slot taken at the stage start
  typedef struct packed {
    logic                dmle;
    logic [EL_LEN_W-1:0] len;
    logic [TAU_W-1:0]    tau1;
    logic [TAU_W-1:0]    tau_noise;
    logic [TAU_W-1:0]    tau2;
  } frame_t;

  frame_t       frame;
  frame_t [1:0] slot_frame;
  logic         frame_slot;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign slot_frame[slot] = '{
        dmle: cfg.ctx[slot].dmle,
        len: cfg.ctx[slot].dmle_len,
        tau1: cfg.ctx[slot].dmle_tau1,
        tau_noise: cfg.ctx[slot].dmle_tau_noise,
        tau2: cfg.ctx[slot].dmle_tau2
      };
  end

  mrs_dml_frame_field #(
    .WIDTH($bits(frame_t))
  ) u_frame (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (angle_stage.start),
    .start_slot(angle_stage.slot),
    .slot_field(slot_frame),
    .frame_slot(frame_slot),
    .field     (frame)
  );

  // Subarray intake
  logic                                 row_ready;
  logic                                 row_taken;
  logic        [ EL_LEN-1:0][CAL_W-1:0] raw_i;
  logic        [ EL_LEN-1:0][CAL_W-1:0] raw_q;
  logic signed [ BEXP_W-1:0]            bexp;
  logic        [DML_P_W-1:0]            energy;
  logic        [DML_P_W-1:0]            limit1;
  logic        [LIMIT_W-1:0]            limit_noise;
  logic                                 read_error;

  mrs_dmle_load u_load (
    .clk        (clk),
    .rst_n      (rst_n),
    .elem       (elem),
    .len        (frame.len),
    .tau1       (frame.tau1),
    .tau_noise  (frame.tau_noise),
    .row_taken  (row_taken),
    .row_ready  (row_ready),
    .raw_i      (raw_i),
    .raw_q      (raw_q),
    .bexp       (bexp),
    .energy     (energy),
    .limit1     (limit1),
    .limit_noise(limit_noise),
    .read_error (read_error)
  );

  // Start a sweep, or pass a skipped detection straight to the order queue
  logic                  computed;
  logic                  take;
  logic                  skip;
  logic [  CREDIT_W-1:0] outstanding;
  logic [ EL_HALVES-1:0] busy;
  logic                  take_half;
  logic                  sweep_on;
  logic [EL_STEER_W-1:0] sweep_index;
  logic                  sweep_half;
  logic                  order_in_ready;
  logic                  res_pop;
  logic                  computed_pop;
  logic                  free_valid;
  logic                  free_half;

  assign computed = frame.dmle && !read_error;
  assign take_half = busy[0];
  assign take = row_ready && computed && !sweep_on && (busy != '1) && order_in_ready
             && (outstanding < CREDIT_W'(RES_DEPTH));
  assign skip = row_ready && !computed && order_in_ready;
  assign row_taken = take || skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      sweep_on    <= 1'b0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(take) - CREDIT_W'(computed_pop);
      if (take) begin
        sweep_on <= 1'b1;
      end else if (sweep_index == '1) begin
        sweep_on <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_index <= '0;
      sweep_half  <= 1'b0;
    end else if (take) begin
      sweep_index <= EL_STEER_W'(1);
      sweep_half  <= take_half;
    end else if (sweep_on) begin
      sweep_index <= sweep_index + EL_STEER_W'(1);
    end
  end

  // Track the product-store halves
  for (genvar half = 0; half < EL_HALVES; half++) begin : g_half
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy[half] <= 1'b0;
      end else if (take && (take_half == 1'(half))) begin
        busy[half] <= 1'b1;
      end else if (free_valid && (free_half == 1'(half))) begin
        busy[half] <= 1'b0;
      end
    end
  end

  // Normalize the subarray one cycle after the sweep starts, as the quadrant
  // step first reads it then. The intake takes no subarray element before the
  // next detection's element 64, so the raw values still hold.
  logic signed [ NORM_W-1:0] x_i        [EL_LEN];
  logic signed [ NORM_W-1:0] x_q        [EL_LEN];
  logic                      load_x;
  logic                      shift_down;
  logic        [SHIFT_W-1:0] shift_up;
  logic        [SHIFT_W-1:0] shift_dn;

  assign shift_down = bexp[BEXP_W-1];
  assign shift_up   = SHIFT_W'(bexp);
  assign shift_dn   = SHIFT_W'(-bexp);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_x <= 1'b0;
    end else begin
      load_x <= take;
    end
  end

  for (genvar k = 0; k < EL_LEN; k++) begin : g_norm
    always_ff @(posedge clk) begin
      if (load_x) begin
        if (shift_down) begin
          x_i[k] <= NORM_W'(signed'(raw_i[k]) >>> shift_dn);
          x_q[k] <= NORM_W'(signed'(raw_q[k]) >>> shift_dn);
        end else begin
          x_i[k] <= NORM_W'(raw_i[k]) <<< shift_up;
          x_q[k] <= NORM_W'(raw_q[k]) <<< shift_up;
        end
      end
    end
  end

  // Vector index and half follow the data. A product leaves the tree 21
  // cycles after its address: the quadrant bank read and its register, the
  // quadrant step, 14 micro-rotations, three tree levels and the rounding.
  logic                  addr_valid;
  logic [EL_STEER_W-1:0] addr_index;
  logic                  addr_half;
  logic                  tag_v      [P_DELAY+1];
  logic [EL_STEER_W-1:0] tag_index  [P_DELAY+1];
  logic                  tag_half   [R_DELAY+1];

  assign addr_valid   = take || sweep_on;
  assign addr_index   = sweep_on ? sweep_index : '0;
  assign addr_half    = sweep_on ? sweep_half : take_half;

  assign tag_v[0]     = addr_valid;
  assign tag_index[0] = addr_index;
  assign tag_half[0]  = addr_half;

  for (genvar d = 0; d < P_DELAY; d++) begin : g_tag
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tag_v[d+1] <= 1'b0;
      end else begin
        tag_v[d+1] <= tag_v[d];
      end
    end

    always_ff @(posedge clk) begin
      tag_index[d+1] <= tag_index[d];
    end

    if (d < R_DELAY) begin : g_half_tag
      always_ff @(posedge clk) begin
        tag_half[d+1] <= tag_half[d];
      end
    end
  end

  // Direction banks of table 7
  logic [DIR_COPIES-1:0][        1:0][EL_LEN-1:0] quad_bits;
  logic [DIR_COPIES-1:0][N_MICRO-1:0][EL_LEN-1:0] dir_bits;

  mrs_dml_dirtab #(
    .TABLE     (TBL_EL_DIRECTION),
    .VECTORS   (N_EL_STEER),
    .ELEMENTS  (EL_LEN),
    .WORD_ELEMS(EL_LEN)
  ) u_dirtab (
    .clk      (clk),
    .rst_n    (rst_n),
    .tbl      (tbl),
    .rd_valid (addr_valid),
    .rd_index (addr_index),
    .quad_bits(quad_bits),
    .dir_bits (dir_bits)
  );

  // Rotators
  logic [EL_LEN-1:0][CORDIC_W-1:0] rot_i;
  logic [EL_LEN-1:0][CORDIC_W-1:0] rot_q;

  for (genvar k = 0; k < EL_LEN; k++) begin : g_rot
    logic [DIR_COPIES-1:0][        1:0] quad;
    logic [DIR_COPIES-1:0][N_MICRO-1:0] dir;

    for (genvar c = 0; c < DIR_COPIES; c++) begin : g_copy
      assign quad[c] = {quad_bits[c][1][k], quad_bits[c][0][k]};

      for (genvar i = 0; i < N_MICRO; i++) begin : g_bit
        assign dir[c][i] = dir_bits[c][i][k];
      end
    end

    mrs_dml_cordic u_cordic (
      .clk  (clk),
      .x_i  (x_i[k]),
      .x_q  (x_q[k]),
      .quad (quad),
      .dir  (dir),
      .out_i(rot_i[k]),
      .out_q(rot_q[k])
    );
  end

  // Scalar product, written to the pair engine's store
  mrs_dml_prod_t                  product;
  logic                           wr_valid;
  logic                           wr_half;
  logic          [EL_STEER_W-1:0] wr_index;

  mrs_dml_tree #(
    .INPUTS(EL_LEN),
    .SUM_W (EL_TREE_W),
    .SHIFT (EL_ROUND_SHIFT)
  ) u_tree (
    .clk (clk),
    .in_i(rot_i),
    .in_q(rot_q),
    .r   (product)
  );

  assign wr_valid = tag_v[R_DELAY];
  assign wr_half  = tag_half[R_DELAY];
  assign wr_index = tag_index[R_DELAY];

  // Hand a swept half over once its last product is written
  logic hand_push;
  logic hand_in_ready;
  logic det_valid;
  logic det_ready;
  logic det_half;
  logic [1:0] hand_count;

  assign hand_push = wr_valid && (wr_index == '1);

  mrs_fifo #(
    .WIDTH(1),
    .DEPTH(EL_HALVES)
  ) u_hand (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (hand_push),
    .in_ready (hand_in_ready),
    .in_data  (wr_half),
    .out_valid(det_valid),
    .out_ready(det_ready),
    .out_data (det_half),
    .count    (hand_count)
  );

  // Pair engine
  logic                  best_valid;
  logic [    COST_W-1:0] best_cost;
  logic [EL_STEER_W-1:0] best_low;
  logic [EL_STEER_W-1:0] best_high;

  mrs_dmle_pairs u_pairs (
    .clk       (clk),
    .rst_n     (rst_n),
    .tbl       (tbl),
    .wr_valid  (wr_valid),
    .wr_half   (wr_half),
    .wr_index  (wr_index),
    .wr_data   (product),
    .det_valid (det_valid),
    .det_ready (det_ready),
    .det_half  (det_half),
    .best_valid(best_valid),
    .best_cost (best_cost),
    .best_low  (best_low),
    .best_high (best_high),
    .free_valid(free_valid),
    .free_half (free_half)
  );

  // Power and running maximum
  logic [   DML_P_W-1:0] power;
  logic                  peak_valid;
  logic [EL_STEER_W-1:0] peak_index;
  logic [   DML_P_W-1:0] peak_pa;
  logic [   DML_P_W-1:0] peak_pb;
  logic [   DML_P_W-1:0] peak_pc;

  mrs_dml_power u_power (
    .clk(clk),
    .r  (product),
    .p  (power)
  );

  mrs_dml_peak #(
    .INDEX_W(EL_STEER_W)
  ) u_peak (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (tag_v[P_DELAY]),
    .in_index (tag_index[P_DELAY]),
    .in_power (power),
    .out_valid(peak_valid),
    .index    (peak_index),
    .pa       (peak_pa),
    .pb       (peak_pb),
    .pc       (peak_pc)
  );

  // Detection context from sweep start to refinement
  typedef struct packed {
    logic [DML_P_W-1:0] energy;
    logic [DML_P_W-1:0] limit1;
    logic [LIMIT_W-1:0] limit_noise;
    logic [TAU_W-1:0]   tau2;
  } ctx_t;

  ctx_t       ctx_in;
  ctx_t       ctx;
  logic       ctx_in_ready;
  logic       ctx_valid;
  logic [2:0] ctx_count;
  logic       done;

  assign ctx_in = '{energy: energy, limit1: limit1, limit_noise: limit_noise, tau2: frame.tau2};

  mrs_fifo #(
    .WIDTH($bits(ctx_t)),
    .DEPTH(RES_DEPTH)
  ) u_ctx (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (take),
    .in_ready (ctx_in_ready),
    .in_data  (ctx_in),
    .out_valid(ctx_valid),
    .out_ready(done),
    .out_data (ctx),
    .count    (ctx_count)
  );

  // Refinement and residual test
  logic                         rejected;
  logic        [EL_STEER_W-1:0] best_index;
  logic signed [    FRAC_W-1:0] best_frac;
  logic                         best_edge;
  logic        [   DML_P_W-1:0] residual;

  mrs_dml_refine #(
    .INDEX_W(EL_STEER_W)
  ) u_refine (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (peak_valid),
    .in_index   (peak_index),
    .pa         (peak_pa),
    .pb         (peak_pb),
    .pc         (peak_pc),
    .energy     (ctx.energy),
    .limit1     (ctx.limit1),
    .limit_noise(ctx.limit_noise),
    .read_error (1'b0),
    .out_valid  (done),
    .index      (best_index),
    .frac       (best_frac),
    .edge_hit   (best_edge),
    .wanted     (rejected),
    .residual   (residual)
  );

  // Single-target fit until the best pair of its detection arrives
  typedef struct packed {
    logic [EL_STEER_W-1:0]    index;
    logic signed [FRAC_W-1:0] frac;
    logic                     edge_hit;
    logic                     rejected;
  } single_t;

  typedef struct packed {
    single_t            fit;
    logic [DML_P_W-1:0] energy;
    logic [DML_P_W-1:0] residual;
    logic [TAU_W-1:0]   tau2;
  } one_t;

  one_t       one_in;
  one_t       one;
  logic       one_in_ready;
  logic       one_valid;
  logic [2:0] one_count;
  logic       decide_go;

  assign one_in = '{
      fit: '{index: best_index, frac: best_frac, edge_hit: best_edge, rejected: rejected},
      energy: ctx.energy,
      residual: residual,
      tau2: ctx.tau2
    };

  mrs_fifo #(
    .WIDTH($bits(one_t)),
    .DEPTH(RES_DEPTH)
  ) u_one (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (done),
    .in_ready (one_in_ready),
    .in_data  (one_in),
    .out_valid(one_valid),
    .out_ready(decide_go),
    .out_data (one),
    .count    (one_count)
  );

  // Best pairs, never stalled; the credits leave room for each
  typedef struct packed {
    logic [COST_W-1:0]     cost;
    logic [EL_STEER_W-1:0] low;
    logic [EL_STEER_W-1:0] high;
  } pair_t;

  pair_t       pair;
  logic        pair_in_ready;
  logic        pair_valid;
  logic  [2:0] pair_count;

  mrs_fifo #(
    .WIDTH($bits(pair_t)),
    .DEPTH(RES_DEPTH)
  ) u_pair (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (best_valid),
    .in_ready (pair_in_ready),
    .in_data  ({best_cost, best_low, best_high}),
    .out_valid(pair_valid),
    .out_ready(decide_go),
    .out_data (pair),
    .count    (pair_count)
  );

  // Decide between one and two targets. The DML2 decision reads tau2 and the
  // residual after its first stage, so both are held here and a new decision
  // waits until the previous one has passed them.
  logic                           decided;
  mrs_dml2_res_t                  decision;
  single_t                        fit_d         [DECIDE_LAT+1];
  logic          [DECIDE_LAT-2:0] go_d;
  logic          [   DML_P_W-1:0] held_residual;
  logic          [     TAU_W-1:0] held_tau2;

  assign decide_go = one_valid && pair_valid && (go_d == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_d <= '0;
    end else begin
      go_d <= {go_d[DECIDE_LAT-3:0], decide_go};
    end
  end

  always_ff @(posedge clk) begin
    if (decide_go) begin
      held_residual <= one.residual;
      held_tau2     <= one.tau2;
    end
  end

  // The pair goes in as row and offset, which the decision turns back into
  // the ordered pair

  mrs_dml2_decide u_decide (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (decide_go),
    .cost     (pair.cost),
    .row      (STEER_W'(pair.low)),
    .offset   (OFFSET_W'(pair.high - pair.low - EL_STEER_W'(1))),
    .energy   (one.energy),
    .residual (held_residual),
    .tau2     (held_tau2),
    .out_valid(decided),
    .result   (decision)
  );

  assign fit_d[0] = one.fit;

  for (genvar d = 0; d < DECIDE_LAT; d++) begin : g_fit
    always_ff @(posedge clk) begin
      fit_d[d+1] <= fit_d[d];
    end
  end

  // Result of a computed detection
  single_t       fit;
  logic          two;
  mrs_dmle_res_t computed_res;

  assign fit = fit_d[DECIDE_LAT];
  assign two = fit.rejected && decision.two;

  always_comb begin
    computed_res = '0;
    if (two) begin
      computed_res.count  = 2'd2;
      computed_res.index  = EL_STEER_W'(decision.index_a);
      computed_res.index2 = EL_STEER_W'(decision.index_b);
    end else begin
      computed_res.count    = 2'd1;
      computed_res.index    = fit.index;
      computed_res.frac     = fit.frac;
      computed_res.edge_hit = fit.edge_hit;
    end
  end

  mrs_dmle_res_t       computed_head;
  logic                computed_in_ready;
  logic                computed_valid;
  logic          [2:0] computed_count;

  mrs_fifo #(
    .WIDTH($bits(mrs_dmle_res_t)),
    .DEPTH(RES_DEPTH)
  ) u_computed (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (decided),
    .in_ready (computed_in_ready),
    .in_data  (computed_res),
    .out_valid(computed_valid),
    .out_ready(computed_pop),
    .out_data (computed_head),
    .count    (computed_count)
  );

  // Results in detection order; a skipped detection waits for those before it
  logic       order_valid;
  logic       order_computed;
  logic [3:0] order_count;

  mrs_fifo #(
    .WIDTH(1),
    .DEPTH(ORDER_DEPTH)
  ) u_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (row_taken),
    .in_ready (order_in_ready),
    .in_data  (computed),
    .out_valid(order_valid),
    .out_ready(res_pop),
    .out_data (order_computed),
    .count    (order_count)
  );

  assign res.valid    = order_valid && (!order_computed || computed_valid);
  assign res.data     = order_computed ? computed_head : '0;
  assign res_pop      = res.valid && res.ready;
  assign computed_pop = res_pop && order_computed;

  // Queue levels and readies are bounded by the credits; the checker watches them
  logic unused_levels;

  assign unused_levels = &{1'b0, frame_slot, ctx_in_ready, ctx_valid, ctx_count, one_in_ready, one_count,
                           pair_in_ready, pair_count, computed_in_ready, computed_count,
                           order_count, hand_in_ready, hand_count,
                           decision.index_a[STEER_W-1:EL_STEER_W],
                           decision.index_b[STEER_W-1:EL_STEER_W]};

endmodule
