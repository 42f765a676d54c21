// Cover point binds

bind mrs_top mrs_top_cover #(
  .AXI_ID_W  (mrs_pkg::AXI_ID_W),
  .AXI_ADDR_W(mrs_pkg::AXI_ADDR_W),
  .BASE_LSB  (mrs_pkg::BASE_LSB),
  .CUBE_BYTES(mrs_pkg::CUBE_BYTES)
) u_top_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .axi_rst_n    (axi_rst_n),
  .s_axis_tvalid(s_axis_tvalid),
  .m_axi_awvalid(m_axi_awvalid),
  .m_axi_awready(m_axi_awready),
  .m_axi_awid   (m_axi_awid),
  .m_axi_awaddr (m_axi_awaddr),
  .m_axi_wvalid (m_axi_wvalid),
  .m_axi_wready (m_axi_wready),
  .m_axi_wexp   (m_axi_wdata[3:0]),
  .m_axi_wlast  (m_axi_wlast),
  .m_axi_bvalid (m_axi_bvalid),
  .m_axi_bready (m_axi_bready),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_arready(m_axi_arready),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready),
  .m_axi_rid    (m_axi_rid),
  .m_axi_rresp  (m_axi_rresp),
  .m_axi_rlast  (m_axi_rlast),
  .admit        (acq.req && acq.grant),
  .admit_slot   (acq.slot),
  .ctx_bfp      ({cfg.ctx[1].cube_bfp, cfg.ctx[0].cube_bfp}),
  .slot_busy    ({(cfg.rc_owner[1] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[1] != mrs_pkg::OWNER_FREE),
                  (cfg.rc_owner[0] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[0] != mrs_pkg::OWNER_FREE)}),
  .rc_base      ('{cfg.ctx[0].rc_base0, cfg.ctx[1].rc_base1}),
  .dc_base      ('{cfg.ctx[0].dc_base0, cfg.ctx[1].dc_base1}),
  .tile_format_error(evt.tile_format_error),
  .snap_format_error(evt.snap_format_error)
);

bind mrs_top mrs_ddm_cover u_ddm_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .admit        (acq.req && acq.grant),
  .admit_slot   (acq.slot),
  .ctx_ddm      ({cfg.ctx[1].ddm, cfg.ctx[0].ddm}),
  .ctx_sub_bands('{cfg.ctx[0].n_tx, cfg.ctx[1].n_tx}),
  .ctx_n_ddm    ('{cfg.ctx[0].n_ddm, cfg.ctx[1].n_ddm}),
  .slot_busy    ({(cfg.rc_owner[1] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[1] != mrs_pkg::OWNER_FREE),
                  (cfg.rc_owner[0] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[0] != mrs_pkg::OWNER_FREE)}),
  .angle_start  (angle_stage.start),
  .angle_slot   (angle_stage.slot),
  .meta_valid   (meta.valid),
  .meta_ready   (meta.ready),
  .meta_data    (meta.data)
);

bind mrs_top mrs_dmle_cover u_dmle_cover (
  .clk        (clk),
  .rst_n      (rst_n),
  .admit      (acq.req && acq.grant),
  .admit_slot (acq.slot),
  .ctx_dmle   ({cfg.ctx[1].dmle, cfg.ctx[0].dmle}),
  .ctx_len    ('{cfg.ctx[0].dmle_len, cfg.ctx[1].dmle_len}),
  .slot_busy  ({(cfg.rc_owner[1] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[1] != mrs_pkg::OWNER_FREE),
                (cfg.rc_owner[0] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[0] != mrs_pkg::OWNER_FREE)}),
  .angle_start(angle_stage.start),
  .angle_slot (angle_stage.slot),
  .res_valid  (dmle_res.valid),
  .res_ready  (dmle_res.ready),
  .res_data   (dmle_res.data)
);

bind mrs_top mrs_vel_cover u_vel_cover (
  .clk           (clk),
  .rst_n         (vel_rst_n),
  .detect_start  (detect_stage.start),
  .detect_slot   (detect_stage.slot),
  .detect_aborted(detect_stage.aborted),
  .ctx_vel       ({cfg.ctx[1].vel, cfg.ctx[0].vel}),
  .ctx_ddm       ({cfg.ctx[1].ddm, cfg.ctx[0].ddm}),
  .no_map        (vel.no_map),
  .res_valid     (vel.res_valid),
  .res           (vel.res),
  .row_outside   (u_vel.hyp_valid && !u_vel.hyp.in_range && !vel.no_map),
  .angle_start   (angle_stage.start),
  .angle_slot    (angle_stage.slot),
  .det_valid     (det.valid),
  .det_ready     (det.ready),
  .det_data      (det.data)
);

bind mrs_ingest_rx mrs_ingest_cover u_cover (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .configured            (cfg.configured),
  .idle                  (state == ST_IDLE),
  .accept                (accept),
  .bad_beat              (bad_beat),
  .tags_match            (tags_match),
  .beat_last             (beat_last),
  .at_last_beat          (at_last_beat),
  .frame_start_abort     (frame_start_abort),
  .frame_start_first_line(!user.frame_start && (user.rx == '0) && (user.tx == '0) &&
                          (user.loop == '0) && beat_valid)
);

bind mrs_ingest_cond mrs_ingest_cond_cover #(
  .DIFF_W(DIFF_W),
  .COND_W(COND_W)
) u_cond_cover (
  .clk   (clk),
  .rst_n (rst_n),
  .valid (s2_valid && !s2_item.marker),
  .diff_i(s2_diff_i),
  .diff_q(s2_diff_q)
);

bind mrs_cfar mrs_cfar_cover #(
  .RANGE_W  (mrs_pkg::RANGE_W),
  .DOPPLER_W(mrs_pkg::DOPPLER_W),
  .N_DOPPLER(mrs_pkg::N_DOPPLER)
) u_cover (
  .clk     (clk),
  .rst_n   (rst_n),
  .overflow((state == ST_FIRST) && cell_last && ((found + DET_CNT_W'(cell_hit)) > DET_CNT_W'(DET_MAX))),
  .hit     (cell_hit),
  .range   (cell_det.range),
  .doppler (cell_det.doppler),
  .reach   (DOPPLER_W'(reach))
);

bind mrs_dml1 mrs_dml_cover u_cover (
  .clk       (clk),
  .rst_n     (rst_n),
  .done      (done),
  .read_error(ctx.read_error),
  .edge_hit  (best_edge),
  .wanted    (wanted),
  .below_cap (below_cap)
);

bind mrs_pcw mrs_pcw_cover u_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .full (ring_full)
);

bind mrs_ctrl_seq mrs_ctrl_cover u_cover (
  .clk        (clk),
  .rst_n      (rst_n),
  .admit      (admit),
  .armed      (armed),
  .set_changes((pending.table_set != ctx_q[!slot].table_set) && (frame_next_q != '0)),
  .acquiring  (acq_busy),
  .angle_busy (angle_busy_q)
);

// The engine has eight lanes, one per bank of table 8
bind mrs_dmle_pairs mrs_dmle_pairs_cover #(
  .LANES(8)
) u_dmle_pairs_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .pair     ({ctl_chain[7].pair,
              ctl_chain[6].pair,
              ctl_chain[5].pair,
              ctl_chain[4].pair,
              ctl_chain[3].pair,
              ctl_chain[2].pair,
              ctl_chain[1].pair,
              ctl_chain[0].pair}),
  .zero_gain({tab_data[7].gain == '0,
              tab_data[6].gain == '0,
              tab_data[5].gain == '0,
              tab_data[4].gain == '0,
              tab_data[3].gain == '0,
              tab_data[2].gain == '0,
              tab_data[1].gain == '0,
              tab_data[0].gain == '0})
);

bind mrs_top mrs_tone_cover u_tone_cover (
  .clk           (clk),
  .rst_n         (ctrl_rst_n),
  .gen_pending   (acq.gen_pending),
  .req           (acq.req),
  .req_generated (acq.req_generated),
  .grant         (acq.grant),
  .selftest_write(apb.psel && apb.penable && !apb.pready && apb.pwrite &&
                  (apb.paddr == mrs_pkg::APB_ADDR_W'('h004)) && apb.pstrb[0] && apb.pwdata[2]),
  .slot_busy     ({(cfg.rc_owner[1] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[1] != mrs_pkg::OWNER_FREE),
                   (cfg.rc_owner[0] != mrs_pkg::OWNER_FREE) || (cfg.dc_owner[0] != mrs_pkg::OWNER_FREE)}),
  .acq_done      (acq.done),
  .detect_start  (detect_stage.start),
  .detect_slot   (detect_stage.slot),
  .ctx_add       ({cfg.ctx[1].tone_add, cfg.ctx[0].tone_add}),
  .ctx_generated ({cfg.ctx[1].generated, cfg.ctx[0].generated}),
  .ctx_bfp       ({cfg.ctx[1].cube_bfp, cfg.ctx[0].cube_bfp}),
  .ctx_ddm       ({cfg.ctx[1].ddm, cfg.ctx[0].ddm}),
  .ctx_vel       ({cfg.ctx[1].vel, cfg.ctx[0].vel}),
  .ctx_noise_on  ({cfg.ctx[1].tone_noise != '0, cfg.ctx[0].tone_noise != '0}),
  .ctx_k_on      ({cfg.ctx[1].check_k != '0, cfg.ctx[0].check_k != '0}),
  .stt_valid     (evt.stt_valid),
  .stt_status    (evt.stt_status)
);

bind mrs_ingest_inject mrs_tone_sum_cover #(
  .WIDE_W(WIDE_W)
) u_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .out_valid(out_valid),
  .wide     ('{g_sample[0].wide_i, g_sample[0].wide_q, g_sample[1].wide_i, g_sample[1].wide_q})
);
