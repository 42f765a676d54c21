// Checker binds of the control unit

bind mrs_ctrl_seq mrs_ctrl_seq_chk u_seq_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .configured   (configured),
  .armed        (armed),
  .angle_hold   (angle_hold),
  .grant        (acq.grant),
  .grant_frame  (acq.frame),
  .grant_slot   (acq.slot),
  .grant_generated(acq.req_generated),
  .stream_count (stream_count_q),
  .acq_done     (acq.done),
  .acq_done_slot(acq.done_slot),
  .in_flight    (in_flight_q),
  .acq_finished (acq_done_q),
  .start        ({angle_stage.start, detect_stage.start, doppler_stage.start}),
  .busy         ({angle_busy_q, detect_busy_q, doppler_busy_q}),
  .done         ({angle_stage.done, detect_stage.done, doppler_stage.done}),
  .frame        ({angle_stage.frame, detect_stage.frame, doppler_stage.frame}),
  .slot         ({angle_stage.slot, detect_stage.slot, doppler_stage.slot}),
  .aborted      ({angle_stage.aborted, detect_stage.aborted, doppler_stage.aborted}),
  .rc_owner     (rc_owner_q),
  .dc_owner     (dc_owner_q),
  .pending      (pending),
  .ctx          (ctx_q)
);

bind mrs_ctrl mrs_ctrl_regs_chk u_regs_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .psel      (apb.psel),
  .penable   (apb.penable),
  .pwrite    (apb.pwrite),
  .paddr     (apb.paddr),
  .pwdata    (apb.pwdata),
  .pstrb     (apb.pstrb),
  .pready    (apb.pready),
  .pslverr   (apb.pslverr),
  .prdata    (apb.prdata),
  .tbl_wr    (tbl.wr),
  .tbl_id    (tbl.id),
  .angle_hold(angle_hold),
  .angle_busy(angle_busy),
  .irq       (irq),
  .irq_status(irq_status),
  .irq_enable(u_regs.irq_enable_q)
);

bind mrs_ctrl_stat mrs_ctrl_stat_chk u_stat_chk (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .admit                 (admit),
  .admit_slot            (admit_slot),
  .tile_format_error     (evt.tile_format_error),
  .tile_format_error_slot(evt.tile_format_error_slot),
  .snap_format_error     (evt.snap_format_error),
  .format_errors         (counter_values[CNT_FORMAT_ERRORS]),
  .err_status            (err_q),
  .fstat_format_error    ({fstat_q[1].format_error, fstat_q[0].format_error})
);

bind mrs_ctrl_counter mrs_ctrl_counter_chk #(
  .WIDTH(WIDTH),
  .LOW_W(LOW_W)
) u_counter_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .first   (first),
  .second  (second),
  .value   (value),
  .low_max (low_max_q),
  .low_near(low_near_q)
);

bind mrs_ctrl mrs_ctrl_stt_chk u_stt_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .selftest_write(u_regs.write_ok && u_regs.selftest),
  .gen_pending   (gen_pending),
  .grant         (acq.grant),
  .req_generated (acq.req_generated),
  .stream_count  (u_seq.stream_count_q),
  .stt_valid     (evt.stt_valid),
  .stt_failed    (evt.stt_status.failed),
  .irq_status    (irq_status)
);
