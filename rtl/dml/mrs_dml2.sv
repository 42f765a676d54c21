// Two-target DML estimator

module mrs_dml2
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_tbl_if.unit      tbl,
        mrs_stage_if.monitor angle_stage,
        mrs_prod_if.dml2     prod,
        mrs_hs_if.source     res
);

  localparam int unsigned RES_DEPTH = 2;
  localparam int unsigned CREDIT_W = 2;
  localparam int unsigned COUNT_W = $clog2(DML_SLOTS + 1);

  // Frame context
  // The slot is read only inside u_tau2
  /* verilator lint_off UNUSEDSIGNAL */
  logic             frame_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAU_W-1:0] tau2;

  // Take the frame's slot and register its tau2 away from the context port. The
  // first decision of a frame comes long after the slot is taken, so the copy
  // is always current.
  mrs_dml_frame_field #(
    .WIDTH(TAU_W)
  ) u_tau2 (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (angle_stage.start),
    .start_slot(angle_stage.slot),
    .slot_field({cfg.ctx[1].dml_tau2, cfg.ctx[0].dml_tau2}),
    .frame_slot(frame_slot),
    .field     (tau2)
  );

  // Free product slots; the lowest free one is offered
  logic         [ DML_SLOTS-1:0] free_mask;
  logic         [ DML_SLOTS-1:0] free_set;
  logic         [ DML_SLOTS-1:0] free_clear;
  logic         [DML_SLOT_W-1:0] free_first;
  logic                          done;
  mrs_dml_req_t                  run_ctx;

  always_comb begin
    free_first = '0;
    for (int s = DML_SLOTS - 1; s >= 0; s--) begin
      if (free_mask[s]) begin
        free_first = DML_SLOT_W'(s);
      end
    end
  end

  assign prod.alloc_valid = (free_mask != '0);
  assign prod.alloc_slot  = free_first;

  always_comb begin
    free_set   = '0;
    free_clear = '0;
    if (prod.alloc_valid && prod.alloc_ready) begin
      free_clear[prod.alloc_slot] = 1'b1;
    end
    if (prod.rel_valid) begin
      free_set[prod.rel_slot] = 1'b1;
    end
    if (done) begin
      free_set[run_ctx.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask <= '1;
    end else begin
      free_mask <= (free_mask & ~free_clear) | free_set;
    end
  end

  // Requests wait in order; one entry per slot, so the queue never fills
  mrs_dml_req_t               req_head;
  logic                       req_valid;
  logic                       start;
  logic         [COUNT_W-1:0] req_count;

  mrs_fifo #(
    .WIDTH($bits(mrs_dml_req_t)),
    .DEPTH(DML_SLOTS)
  ) u_req (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (prod.req_valid),
    .in_ready (prod.req_ready),
    .in_data  (prod.req),
    .out_valid(req_valid),
    .out_ready(start),
    .out_data (req_head),
    .count    (req_count)
  );

  // Detections between start and result
  logic [CREDIT_W-1:0] in_flight;
  logic                res_pop;
  logic                run_valid;
  logic                run_ready;
  logic [         1:0] run_count;

  assign res_pop = res.valid && res.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CREDIT_W'(start) - CREDIT_W'(res_pop);
    end
  end

  mrs_fifo #(
    .WIDTH($bits(mrs_dml_req_t)),
    .DEPTH(RES_DEPTH)
  ) u_run (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (start),
    .in_ready (run_ready),
    .in_data  (req_head),
    .out_valid(run_valid),
    .out_ready(done),
    .out_data (run_ctx),
    .count    (run_count)
  );

  // Schedule
  mrs_dml_ctl_t                       ctl0;
  logic         [1:0]                 rd_valid;
  logic         [1:0][DML_SLOT_W-1:0] rd_slot;
  logic         [1:0][   STEER_W-1:0] rd_index;

  mrs_dml2_sched u_sched (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_slot (req_head.slot),
    .credit_ok(in_flight < CREDIT_W'(RES_DEPTH)),
    .start    (start),
    .ctl      (ctl0),
    .rd_valid (rd_valid),
    .rd_slot  (rd_slot),
    .rd_index (rd_index)
  );

  // Products of the two streams and their powers
  mrs_dml_prod_t [1:0]              bcast_r;
  logic          [1:0][DML_P_W-1:0] bcast_p;

  mrs_dml_prodbuf u_prodbuf (
    .clk     (clk),
    .wr_valid(prod.wr_valid),
    .wr_slot (prod.wr_slot),
    .wr_index(prod.wr_index),
    .wr_data (prod.wr_data),
    .rd_valid(rd_valid),
    .rd_slot (rd_slot),
    .rd_index(rd_index),
    .rd_data (bcast_r)
  );

  for (genvar p = 0; p < 2; p++) begin : g_power
    mrs_dml_power u_power (
      .clk(clk),
      .r  (bcast_r[p]),
      .p  (bcast_p[p])
    );
  end

  // Lane k runs lane 0's control k cycles later; its bank is addressed one
  // cycle ahead of that.
  mrs_dml_ctl_t ctl_pre;
  mrs_dml_ctl_t ctl_chain[N_LANE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_pre <= '0;
    end else begin
      ctl_pre <= ctl0;
    end
  end

  for (genvar k = 0; k < N_LANE; k++) begin : g_chain
    mrs_dml_ctl_t ctl_before;

    if (k == 0) begin : g_first
      assign ctl_before = ctl_pre;
    end else begin : g_next
      assign ctl_before = ctl_chain[k-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctl_chain[k] <= '0;
      end else begin
        ctl_chain[k] <= ctl_before;
      end
    end
  end

  // Pair table
  logic          [N_LANE-1:0]                  tab_en;
  logic          [N_LANE-1:0][PAIR_ADDR_W-1:0] tab_addr;
  mrs_dml_pair_t [N_LANE-1:0]                  tab_data;

  for (genvar k = 0; k < N_LANE; k++) begin : g_tab_addr
    if (k == 0) begin : g_first
      assign tab_en[k]   = ctl_pre.pair;
      assign tab_addr[k] = {ctl_pre.round, ctl_pre.offset};
    end else begin : g_next
      assign tab_en[k]   = ctl_chain[k-1].pair;
      assign tab_addr[k] = {ctl_chain[k-1].round, ctl_chain[k-1].offset};
    end
  end

  mrs_dml_pairtab u_pairtab (
    .clk    (clk),
    .rst_n  (rst_n),
    .tbl    (tbl),
    .rd_en  (tab_en),
    .rd_addr(tab_addr),
    .rd_data(tab_data)
  );

  // Lanes, merged one after the other
  mrs_dml_best_t red      [N_LANE+1];
  logic          red_valid[  N_LANE];

  assign red[0] = '0;

  for (genvar k = 0; k < N_LANE; k++) begin : g_lane
    mrs_dml_lane #(
      .LANE(k)
    ) u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl_chain[k]),
      .entry    (tab_data[k]),
      .bcast_r  (bcast_r),
      .bcast_p  (bcast_p),
      .red_in   (red[k]),
      .red_out  (red[k+1]),
      .red_valid(red_valid[k])
    );
  end

  // Copy the head context, to keep the queue read pointer off the residual
  // subtract. The head changes at least a full schedule before the last pair
  // merges, which makes the copy exact.
  logic [DML_P_W-1:0] run_energy;
  logic [DML_P_W-1:0] run_residual;

  always_ff @(posedge clk) begin
    run_energy   <= run_ctx.energy;
    run_residual <= run_ctx.residual;
  end

  // Decision and result
  mrs_dml2_res_t       result;
  logic                res_in_ready;
  logic          [1:0] res_count;

  mrs_dml2_decide u_decide (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (red_valid[N_LANE-1]),
    .cost     (red[N_LANE].cost),
    .row      (red[N_LANE].row),
    .offset   (red[N_LANE].offset),
    .energy   (run_energy),
    .residual (run_residual),
    .tau2     (tau2),
    .out_valid(done),
    .result   (result)
  );

  mrs_fifo #(
    .WIDTH($bits(mrs_dml2_res_t)),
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

  // Queue levels and readies are bounded by the credits; the checker watches them
  logic unused_levels;

  assign unused_levels = &{1'b0, req_count, run_valid, run_ready, run_count, res_in_ready, res_count,
                           red[N_LANE].valid};

endmodule
