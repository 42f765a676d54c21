// CFAR checker bind

bind mrs_cfar mrs_cfar_chk u_cfar_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .stage_start(stage.start),
  .stage_done (stage.done),
  .angle_start(angle_stage.start),
  .angle_done (angle_stage.done),
  .nci_wr     (nci.wr),
  .idle       (state == ST_IDLE),
  .walking    (state == ST_WALK),
  .final_pass (state == ST_FINAL),
  .rd_valid   (rd_valid),
  .pass_start (pass_start),
  .cell_last  (cell_last),
  .cell_hit   (cell_hit),
  .list_wr    (list_wr),
  .written    (written),
  .length     (length),
  .total      (total),
  .drops      (drops),
  .walk_done  (walk_done),
  .det_valid  (det.valid),
  .det_ready  (det.ready),
  .det_data   (det.data)
);
