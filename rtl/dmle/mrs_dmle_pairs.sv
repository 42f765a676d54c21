// Elevation pair engine

module mrs_dmle_pairs
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
         mrs_tbl_if.unit                  tbl,
  input  logic                            wr_valid,
  input  logic                            wr_half,
  input  logic           [EL_STEER_W-1:0] wr_index,
  input  mrs_dml_prod_t                   wr_data,
  input  logic                            det_valid,
  output logic                            det_ready,
  input  logic                            det_half,
  output logic                            best_valid,
  output logic           [    COST_W-1:0] best_cost,
  output logic           [EL_STEER_W-1:0] best_low,
  output logic           [EL_STEER_W-1:0] best_high,
  output logic                            free_valid,
  output logic                            free_half
);

  // Schedule
  mrs_dmle_ctl_t                       ctl0;
  logic          [1:0]                 rd_valid;
  logic          [1:0]                 rd_half;
  logic          [1:0][EL_STEER_W-1:0] rd_index;

  mrs_dmle_pairs_sched u_sched (
    .clk       (clk),
    .rst_n     (rst_n),
    .det_valid (det_valid),
    .det_ready (det_ready),
    .det_half  (det_half),
    .ctl       (ctl0),
    .rd_valid  (rd_valid),
    .rd_half   (rd_half),
    .rd_index  (rd_index),
    .free_valid(free_valid),
    .free_half (free_half)
  );

  // Products of the two streams and their powers
  mrs_dml_prod_t [1:0]              bcast_r;
  logic          [1:0][DML_P_W-1:0] bcast_p;

  mrs_dmle_prodstore u_store (
    .clk     (clk),
    .wr_valid(wr_valid),
    .wr_half (wr_half),
    .wr_index(wr_index),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_half (rd_half),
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

  // Lane k runs lane 0's control k cycles later, and its bank is addressed
  // one cycle ahead of that. The store's two-cycle read matches the first
  // two registers of the chain.
  mrs_dmle_ctl_t ctl_pre;
  mrs_dmle_ctl_t ctl_chain[EL_LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_pre <= '0;
    end else begin
      ctl_pre <= ctl0;
    end
  end

  for (genvar k = 0; k < EL_LANES; k++) begin : g_chain
    mrs_dmle_ctl_t ctl_before;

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

  // Pair table, bank k for the rows of lane k
  logic           [EL_LANES-1:0]                          tab_en;
  logic           [EL_LANES-1:0][EL_PAIR_BANK_ADDR_W-1:0] tab_addr;
  mrs_dmle_pair_t [EL_LANES-1:0]                          tab_data;

  for (genvar k = 0; k < EL_LANES; k++) begin : g_tab_addr
    if (k == 0) begin : g_first
      assign tab_en[k]   = ctl_pre.pair;
      assign tab_addr[k] = {ctl_pre.round, ctl_pre.offset};
    end else begin : g_next
      assign tab_en[k]   = ctl_chain[k-1].pair;
      assign tab_addr[k] = {ctl_chain[k-1].round, ctl_chain[k-1].offset};
    end
  end

  mrs_dmle_pairtab u_pairtab (
    .clk    (clk),
    .rst_n  (rst_n),
    .tbl    (tbl),
    .rd_en  (tab_en),
    .rd_addr(tab_addr),
    .rd_data(tab_data)
  );

  // Lanes
  mrs_dmle_ctl_t [EL_LANES-1:0]             cost_ctl;
  logic          [EL_LANES-1:0][COST_W-1:0] cost;

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane
    mrs_dmle_lane u_lane (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl_chain[k]),
      .entry   (tab_data[k]),
      .bcast_r (bcast_r),
      .bcast_p (bcast_p),
      .cost_ctl(cost_ctl[k]),
      .cost    (cost[k])
    );
  end

  // Best pair of the detection
  mrs_dmle_best u_best (
    .clk       (clk),
    .rst_n     (rst_n),
    .cost_ctl  (cost_ctl),
    .cost      (cost),
    .best_valid(best_valid),
    .best_cost (best_cost),
    .best_low  (best_low),
    .best_high (best_high)
  );

endmodule
