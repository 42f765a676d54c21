// Ingest checker binds

bind mrs_ingest mrs_ingest_chk u_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axis_tvalid (s_axis_tvalid),
  .s_axis_tready (s_axis_tready),
  .generator_owns(generator_owns),
  .gen_valid     (tone.gen_valid),
  .gen_ready     (tone.gen_ready),
  .gen_start     (tone.gen_start),
  .req           (acq.req),
  .req_generated (acq.req_generated),
  .grant         (acq.grant),
  .tone_req_valid(tone.req_valid),
  .tone_req_slot (tone.req.slot),
  .tone_add      ({cfg.ctx[1].tone_add, cfg.ctx[0].tone_add}),
  .generated     ({cfg.ctx[1].generated, cfg.ctx[0].generated})
);

bind mrs_ingest_rx mrs_ingest_rx_chk u_rx_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .beat_ready       (beat_ready),
  .req              (acq.req),
  .grant            (acq.grant),
  .job_push         (job_push),
  .job_in_ready     (unused_job_ready),
  .jobs_pending     (jobs_pending),
  .half_busy        (half_busy),
  .release_valid    (release_valid),
  .release_half     (release_half),
  .line_done        (line_done),
  .write_half       (write_half),
  .direct_valid     (direct_valid),
  .inject_valid     (inject_valid),
  .in_frame         (state == ST_FRAME),
  .generated        (generated_q),
  .context_generated(cfg.ctx[slot_q].generated)
);

bind mrs_ingest_cond mrs_ingest_cond_chk u_cond_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .out_push     (out_push),
  .out_in_ready (unused_out_ready),
  .line_push    (prep_valid[2]),
  .line_in_ready(unused_line_ready),
  .in_flight    (in_flight),
  .out_count    (out_count),
  .issue_sample (issue_sample),
  .remaining    (remaining)
);

bind mrs_ingest_skid mrs_ingest_skid_chk #(
  .WIDTH(WIDTH)
) u_skid_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .hold     (hold),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data)
);

bind mrs_ingest_inject mrs_ingest_inject_chk u_inject_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .tone_req_valid(tone_req_valid),
  .tone_sum_valid(tone_sum_valid),
  .out_valid     (out_valid),
  .out_is_beat   (out_entry.is_beat),
  .busy          (busy)
);
