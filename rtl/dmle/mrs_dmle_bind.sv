// Checker binds of the elevation DML unit

bind mrs_dmle_pairs mrs_dmle_pairs_chk u_pairs_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .det_valid  (det_valid),
  .det_ready  (det_ready),
  .det_half   (det_half),
  .wr_valid   (wr_valid),
  .wr_half    (wr_half),
  .rd_valid   (rd_valid),
  .rd_half    (rd_half),
  .rd_index   (rd_index),
  .free_valid (free_valid),
  .free_half  (free_half),
  .best_valid (best_valid),
  .run        (u_sched.run),
  .lane_ctl   (ctl_chain),
  .lane_entry (tab_data),
  .tab_en     (tab_en),
  .tab_wr     (u_pairtab.wr_q && u_pairtab.wr_odd),
  .tab_wr_bank(u_pairtab.wr_lane),
  .tbl_wr     (tbl.wr),
  .tbl_id     (tbl.id)
);
