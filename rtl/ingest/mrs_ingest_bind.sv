// Ingest checker binds

bind mrs_ingest_rx mrs_ingest_rx_chk u_rx_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .beat_ready   (beat_ready),
  .req          (acq.req),
  .grant        (acq.grant),
  .job_push     (job_push),
  .job_in_ready (unused_job_ready),
  .jobs_pending (jobs_pending),
  .half_busy    (half_busy),
  .release_valid(release_valid),
  .release_half (release_half),
  .line_done    (line_done),
  .write_half   (write_half)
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
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data)
);
