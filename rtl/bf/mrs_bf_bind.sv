// Beamformer checker bind

bind mrs_bf mrs_bf_chk #(
  .RES_DEPTH(RES_DEPTH),
  .CNT_W    (RES_CNT_W)
) u_bf_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .angle_start(angle_stage.start),
  .elem_valid (elem.valid),
  .elem_ready (elem.ready),
  .elem_data  (elem_in),
  .full       (full_q),
  .go         (go),
  .peak_valid (peak_valid),
  .el_valid   (el_valid),
  .snr_valid  (snr_valid),
  .jobs       (jobs_q),
  .job_count  (job_count),
  .el_count   (el_count),
  .res_count  (res_count)
);
