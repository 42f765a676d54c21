// Single-target DML estimator

module mrs_dml1
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_tbl_if.unit      tbl,
        mrs_stage_if.monitor angle_stage,
        mrs_hs_if.sink       elem,
        mrs_prod_if.dml1     prod,
        mrs_hs_if.source     res
);

  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned R_DELAY = 24;
  localparam int unsigned P_DELAY = R_DELAY + POWER_LAT;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned CAP_W = 13;

  // Frame context and request count
  logic             frame_slot;
  logic [CAP_W-1:0] req_count;
  logic [TAU_W-1:0] tau1;
  logic [TAU_W-1:0] tau_noise;
  logic [CAP_W-1:0] req_cap;

  assign tau1      = cfg.ctx[frame_slot].dml_tau1;
  assign tau_noise = cfg.ctx[frame_slot].dml_tau_noise;

  // Take the frame's slot and register its request cap, so that no path runs
  // from the context port to the product port. The first result of a frame
  // comes hundreds of cycles after the slot is taken, so the copy is always
  // current.
  mrs_dml_frame_field #(
    .WIDTH(CAP_W)
  ) u_req_cap (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (angle_stage.start),
    .start_slot(angle_stage.slot),
    .slot_field({cfg.ctx[1].dml_req_cap, cfg.ctx[0].dml_req_cap}),
    .frame_slot(frame_slot),
    .field     (req_cap)
  );

  // Row intake
  logic                                 row_ready;
  logic                                 take;
  logic        [ROW_LEN-1:0][CAL_W-1:0] raw_i;
  logic        [ROW_LEN-1:0][CAL_W-1:0] raw_q;
  logic signed [ BEXP_W-1:0]            bexp;
  logic        [DML_P_W-1:0]            energy;
  logic        [DML_P_W-1:0]            limit1;
  logic        [LIMIT_W-1:0]            limit_noise;
  logic                                 read_error;

  mrs_dml1_load u_load (
    .clk        (clk),
    .rst_n      (rst_n),
    .elem       (elem),
    .tau1       (tau1),
    .tau_noise  (tau_noise),
    .take       (take),
    .row_ready  (row_ready),
    .raw_i      (raw_i),
    .raw_q      (raw_q),
    .bexp       (bexp),
    .energy     (energy),
    .limit1     (limit1),
    .limit_noise(limit_noise),
    .read_error (read_error)
  );

  // Sweep start: a row, a free product slot and room for its result
  logic [  CREDIT_W-1:0] outstanding;
  logic                  sweep_on;
  logic [   STEER_W-1:0] sweep_index;
  logic [DML_SLOT_W-1:0] sweep_slot;
  logic                  res_pop;
  logic                  ctx_in_ready;

  assign take = row_ready && prod.alloc_valid && !sweep_on && (outstanding < CREDIT_W'(RES_DEPTH));
  assign prod.alloc_ready = take;
  assign res_pop = res.valid && res.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      sweep_on    <= 1'b0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(take) - CREDIT_W'(res_pop);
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
      sweep_slot  <= '0;
    end else if (take) begin
      sweep_index <= STEER_W'(1);
      sweep_slot  <= prod.alloc_slot;
    end else if (sweep_on) begin
      sweep_index <= sweep_index + STEER_W'(1);
    end
  end

  // Normalize the row into the sweep registers one cycle after the sweep
  // starts, as the quadrant step first reads them. No element enters while a
  // row waits, so the row buffer still holds the row in that cycle.
  logic signed [ NORM_W-1:0] x_i        [ROW_LEN];
  logic signed [ NORM_W-1:0] x_q        [ROW_LEN];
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

  for (genvar m = 0; m < ROW_LEN; m++) begin : g_norm
    always_ff @(posedge clk) begin
      if (load_x) begin
        if (shift_down) begin
          x_i[m] <= NORM_W'(signed'(raw_i[m]) >>> shift_dn);
          x_q[m] <= NORM_W'(signed'(raw_q[m]) >>> shift_dn);
        end else begin
          x_i[m] <= NORM_W'(raw_i[m]) <<< shift_up;
          x_q[m] <= NORM_W'(raw_q[m]) <<< shift_up;
        end
      end
    end
  end

  // Vector index and slot follow the data to the product. A product leaves the
  // tree 24 cycles after its address: the quadrant bank read and its register,
  // the quadrant step, 14 micro-rotations, six tree levels and the rounding.
  logic                  addr_valid;
  logic [   STEER_W-1:0] addr_index;
  logic [DML_SLOT_W-1:0] addr_slot;
  logic                  tag_v      [P_DELAY+1];
  logic [   STEER_W-1:0] tag_index  [P_DELAY+1];
  logic [DML_SLOT_W-1:0] tag_slot   [R_DELAY+1];

  assign addr_valid   = take || sweep_on;
  assign addr_index   = sweep_on ? sweep_index : '0;
  assign addr_slot    = sweep_on ? sweep_slot : prod.alloc_slot;

  assign tag_v[0]     = addr_valid;
  assign tag_index[0] = addr_index;
  assign tag_slot[0]  = addr_slot;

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

    if (d < R_DELAY) begin : g_slot
      always_ff @(posedge clk) begin
        tag_slot[d+1] <= tag_slot[d];
      end
    end
  end

  // Direction banks
  logic [DIR_COPIES-1:0][        1:0][ROW_LEN-1:0] quad_bits;
  logic [DIR_COPIES-1:0][N_MICRO-1:0][ROW_LEN-1:0] dir_bits;

  mrs_dml_dirtab u_dirtab (
    .clk      (clk),
    .rst_n    (rst_n),
    .tbl      (tbl),
    .rd_valid (addr_valid),
    .rd_index (addr_index),
    .quad_bits(quad_bits),
    .dir_bits (dir_bits)
  );

  // Rotators
  logic [ROW_LEN-1:0][CORDIC_W-1:0] rot_i;
  logic [ROW_LEN-1:0][CORDIC_W-1:0] rot_q;

  for (genvar m = 0; m < ROW_LEN; m++) begin : g_rot
    logic [DIR_COPIES-1:0][        1:0] quad;
    logic [DIR_COPIES-1:0][N_MICRO-1:0] dir;

    for (genvar c = 0; c < DIR_COPIES; c++) begin : g_copy
      assign quad[c] = {quad_bits[c][1][m], quad_bits[c][0][m]};

      for (genvar i = 0; i < N_MICRO; i++) begin : g_bit
        assign dir[c][i] = dir_bits[c][i][m];
      end
    end

    mrs_dml_cordic u_cordic (
      .clk  (clk),
      .x_i  (x_i[m]),
      .x_q  (x_q[m]),
      .quad (quad),
      .dir  (dir),
      .out_i(rot_i[m]),
      .out_q(rot_q[m])
    );
  end

  // Scalar product, stored for DML2
  mrs_dml_prod_t product;

  mrs_dml_tree u_tree (
    .clk (clk),
    .in_i(rot_i),
    .in_q(rot_q),
    .r   (product)
  );

  assign prod.wr_valid = tag_v[R_DELAY];
  assign prod.wr_slot  = tag_slot[R_DELAY];
  assign prod.wr_index = tag_index[R_DELAY];
  assign prod.wr_data  = product;

  // Power and running maximum
  logic [DML_P_W-1:0] power;
  logic               peak_valid;
  logic [STEER_W-1:0] peak_index;
  logic [DML_P_W-1:0] peak_pa;
  logic [DML_P_W-1:0] peak_pb;
  logic [DML_P_W-1:0] peak_pc;

  mrs_dml_power u_power (
    .clk(clk),
    .r  (product),
    .p  (power)
  );

  mrs_dml_peak u_peak (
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

  // Detection context from sweep start to result
  typedef struct packed {
    logic [DML_SLOT_W-1:0] slot;
    logic [DML_P_W-1:0]    energy;
    logic [DML_P_W-1:0]    limit1;
    logic [LIMIT_W-1:0]    limit_noise;
    logic                  read_error;
  } ctx_t;

  ctx_t       ctx_in;
  ctx_t       ctx;
  logic       ctx_valid;
  logic [2:0] ctx_count;
  logic       done;

  assign ctx_in = '{
          slot: prod.alloc_slot,
          energy: energy,
          limit1: limit1,
          limit_noise: limit_noise,
          read_error: read_error
      };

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
  logic                      wanted;
  logic        [STEER_W-1:0] best_index;
  logic signed [ FRAC_W-1:0] best_frac;
  logic                      best_edge;
  logic        [DML_P_W-1:0] residual;

  mrs_dml_refine u_refine (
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
    .read_error (ctx.read_error),
    .out_valid  (done),
    .index      (best_index),
    .frac       (best_frac),
    .edge_hit   (best_edge),
    .wanted     (wanted),
    .residual   (residual)
  );

  // Request cap
  logic below_cap;

  assign below_cap = (req_count < req_cap);

  always_ff @(posedge clk) begin
    if (!rst_n || angle_stage.start) begin
      req_count <= '0;
    end else if (done && wanted && below_cap) begin
      req_count <= req_count + CAP_W'(1);
    end
  end

  // Result, and the slot passed on or given back
  mrs_dml1_res_t       result;
  logic                requested;
  logic                res_in_ready;
  logic          [2:0] res_count;

  assign requested = wanted && below_cap;

  always_comb begin
    result = '0;
    if (!ctx.read_error) begin
      result.index     = best_index;
      result.frac      = best_frac;
      result.edge_hit  = best_edge;
      result.requested = requested;
      result.capped    = wanted && !below_cap;
    end
  end

  mrs_fifo #(
    .WIDTH($bits(mrs_dml1_res_t)),
    .DEPTH(RES_DEPTH)
  ) u_res (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (done),
    .in_ready (res_in_ready),
    .in_data  (result),
    .out_valid(res.valid),
    .out_ready(res.ready),
    .out_data (res.data),
    .count    (res_count)
  );

  assign prod.req_valid    = done && requested;
  assign prod.req.slot     = ctx.slot;
  assign prod.req.energy   = ctx.energy;
  assign prod.req.residual = residual;
  assign prod.rel_valid    = done && !requested;
  assign prod.rel_slot     = ctx.slot;

  // Queue levels and readies are bounded by the credits; the checker watches them
  logic unused_levels;

  assign unused_levels = &{1'b0, ctx_in_ready, ctx_valid, ctx_count, res_in_ready, res_count,
                           prod.req_ready};

endmodule
