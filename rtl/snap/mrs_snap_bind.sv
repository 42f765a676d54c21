// Snapshot fetch checker bind

bind mrs_snap mrs_snap_chk #(
  .SLOTS          (SLOTS),
  .SLOT_W         (SLOT_W),
  .SLOT_CNT_W     (SLOT_CNT_W),
  .BEAT_W         (BEAT_W),
  .ELEM_FIFO_DEPTH(ELEM_FIFO_DEPTH),
  .ELEM_CNT_W     (ELEM_CNT_W)
) u_snap_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .angle_start  (angle_stage.start),
  .angle_aborted(angle_stage.aborted),
  .det_valid    (det.valid),
  .det_ready    (det.ready),
  .det_msg      (det_msg),
  .req_valid    (req_valid_q),
  .req_ready    (snap_rd.req_ready),
  .req          (req_q),
  .data_valid   (snap_rd.data_valid),
  .data_last    (snap_rd.data_last),
  .data_tag     (snap_rd.data_tag),
  .beat         (beat_q),
  .in_flight    (in_flight_q),
  .slot_landed  (slot_landed_q),
  .free         (free),
  .free_slot    (free_slot),
  .push         (push),
  .bf_in_ready  (bf_in_ready),
  .dml_in_ready (dml_in_ready),
  .bf_used      (bf_used),
  .dml_used     (dml_used),
  .meta_push    (meta_push),
  .meta_in_ready(meta_in_ready),
  .end_push     (end_push),
  .end_pending  (end_pending_q)
);
