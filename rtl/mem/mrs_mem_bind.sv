// Checker binds of the memory engine

bind mrs_mem mrs_mem_axi_chk u_axi_chk (
  .clk      (clk),
  .axi_rst_n(axi_rst_n),
  .arvalid  (axi.arvalid),
  .arready  (axi.arready),
  .arid     (axi.arid),
  .araddr   (axi.araddr),
  .arlen    (axi.arlen),
  .arsize   (axi.arsize),
  .arburst  (axi.arburst),
  .awvalid  (axi.awvalid),
  .awready  (axi.awready),
  .awid     (axi.awid),
  .awaddr   (axi.awaddr),
  .awlen    (axi.awlen),
  .awsize   (axi.awsize),
  .awburst  (axi.awburst),
  .wvalid   (axi.wvalid),
  .wready   (axi.wready),
  .wdata    (axi.wdata),
  .wstrb    (axi.wstrb),
  .wlast    (axi.wlast),
  .bvalid   (axi.bvalid),
  .bready   (axi.bready),
  .rvalid   (axi.rvalid),
  .rready   (axi.rready),
  .rlast    (axi.rlast)
);

bind mrs_mem mrs_mem_chk #(
    .N_READ       (N_READ),
    .N_WRITE      (N_WRITE),
    .OUTSTANDING_W(OUTSTANDING_W)
) u_mem_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .owner_refused (evt.owner_refused),
  .rd_outstanding(rd_outstanding_q),
  .wr_outstanding(wr_outstanding_q),
  .rd_grant      (rd_grant),
  .wr_grant      (wr_grant),
  .r_valid       (r_valid),
  .r_id          (r_id),
  .b_valid       (b_valid),
  .b_id          (b_id),
  .w_valid       (w_valid),
  .w_ready       (w_ready),
  .w_last        (w_last),
  .axi_wlast     (axi.wlast)
);

bind mrs_mem_sig mrs_mem_sig_chk u_sig_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .rc_clear     (sig.rc_clear),
  .rc_clear_slot(sig.rc_clear_slot),
  .rc_beat      (rc_beat),
  .rc_slot      (rc_slot),
  .rc_sig       (rc_sig),
  .dc_clear     (sig.dc_clear),
  .dc_clear_slot(sig.dc_clear_slot),
  .dc_beat      (dc_beat),
  .dc_slot      (dc_slot),
  .dc_sig       (dc_sig)
);

bind mrs_mem_rd_port mrs_mem_rd_port_chk #(
    .CLIENT(CLIENT)
) u_rd_port_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .req_valid  (rd.req_valid),
  .req_ready  (rd.req_ready),
  .req        (rd.req),
  .data_valid (rd.data_valid),
  .data_last  (rd.data_last),
  .beat_valid (beat_valid),
  .cpl_valid  (cpl_valid),
  .refuse_beat(refuse_beat),
  .issue_valid(issue_valid),
  .issue_grant(issue_grant),
  .issue_beat (issue_beat),
  .issue_len  (issue_len),
  .last_burst (last_burst),
  .last_beat  (plan.last_beat)
);

bind mrs_mem_agen mrs_mem_agen_chk #(
    .CLIENT(CLIENT)
) u_agen_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .accept         (accept),
  .ctx_bfp        (req.slot ? cfg.ctx[1].cube_bfp : cfg.ctx[0].cube_bfp),
  .ctx_loops      (req.slot ? cfg.ctx[1].n_loop : cfg.ctx[0].n_loop),
  .ctx_slots      (req.slot ? cfg.ctx[1].n_tx : cfg.ctx[0].n_tx),
  .a_valid        (a_valid),
  .b_ready        (b_ready),
  .plan_push      (plan_push),
  .plan_beat      (c_plan.beat),
  .plan_len       (c_plan.len),
  .plan_last_len  (c_plan.last_len),
  .plan_last_burst(c_plan.last_burst),
  .plan_last_beat (c_plan.last_beat)
);

bind mrs_mem_wr_port mrs_mem_wr_port_chk u_wr_port_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .req_valid   (wr.req_valid),
  .req_ready   (wr.req_ready),
  .req         (wr.req),
  .data_valid  (wr.data_valid),
  .data_ready  (wr.data_ready),
  .data        (wr.data),
  .data_last   (wr.data_last),
  .fill_last   (fill_last),
  .buffer_valid(buffer_valid),
  .buffer_pop  (buffer_pop),
  .drop_beat   (drop_beat),
  .drop_last   (drop_last),
  .resp_valid  (resp_valid),
  .cpl_valid   (cpl_valid),
  .rsp_valid   (wr.rsp_valid),
  .slot_push   (wr.req_valid && wr.req_ready),
  .slot_space  (slot_space),
  .slot_valid  (slot_valid),
  .sig_beat    (sig_beat)
);

bind mrs_mem_guard mrs_mem_guard_chk #(
    .READS_W (READS_W),
    .WRITES_W(WRITES_W)
) u_guard_chk (
  .clk       (clk),
  .axi_rst_n (axi_rst_n),
  .hold      (hold),
  .drain_q   (drain_q),
  .idle      (idle),
  .rst_n     (rst_n),
  .ar_ready  (ar_ready),
  .aw_ready  (aw_ready),
  .w_ready   (w_ready),
  .ar_load   (ar_load),
  .aw_load   (aw_load),
  .w_take    (w_take),
  .owed_space(owed_space),
  .w_fill    (w_fill),
  .r_valid   (r_valid),
  .b_valid   (b_valid),
  .reads_q   (reads_q),
  .writes_q  (writes_q)
);

bind mrs_mem_arb mrs_mem_arb_chk #(
    .N(N)
) u_arb_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .request(request),
  .advance(advance),
  .select (select)
);
