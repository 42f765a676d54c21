// Checker binds of the point-cloud writer

bind mrs_pcw_ring mrs_pcw_ring_chk u_ring_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .issue        (issue),
  .entry_summary(entry_summary),
  .issued       (issued_q),
  .head         (head_q),
  .ring_tail    (ring_tail),
  .ring_size_log(ring_size_log),
  .req_valid    (ring_wr.req_valid),
  .req_ready    (ring_wr.req_ready),
  .req          (ring_wr.req),
  .data_valid   (ring_wr.data_valid),
  .data_ready   (ring_wr.data_ready),
  .data         (ring_wr.data),
  .data_last    (ring_wr.data_last),
  .rsp_valid    (ring_wr.rsp_valid)
);

bind mrs_pcw mrs_pcw_chk u_pcw_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .idle             (state_q == PCW_IDLE),
  .records          (state_q == PCW_RECORDS),
  .start            (angle_stage.start),
  .done             (angle_stage.done),
  .meta_ready       (meta.ready),
  .bf_ready         (bf_res.ready),
  .dml1_ready       (dml1_res.ready),
  .dml2_ready       (dml2_res.ready),
  .dmle_ready       (dmle_res.ready),
  .meta_valid       (meta.valid),
  .meta_end         (meta_in.is_end),
  .meta_read_error  (meta_in.read_error),
  .meta_format_error(meta_in.format_error),
  .meta_doppler     (meta_in.det.doppler),
  .meta_ddm         (meta_in.ddm),
  .frame_ddm        (cfg.ctx[slot_q].ddm),
  .frame_n_tx       (cfg.ctx[slot_q].n_tx),
  .frame_dmle       (cfg.ctx[slot_q].dmle),
  .dmle_result      (dmle_in)
);
