// Range FFT checker binds

bind mrs_range_fft mrs_range_fft_chk u_range_fft_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .en        (en),
  .take      (take),
  .at_start  (at_start),
  .mid_take  (mid_take),
  .head_valid(head_valid),
  .head      (head),
  .next_pos  (in_cnt_next[7:0]),
  .in_flight (in_flight),
  .end_take  (end_take),
  .end_ready (end_ready)
);

bind mrs_range_fft_turn mrs_range_fft_turn_chk u_turn_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .en           (en),
  .out_valid    (out_valid),
  .out_keep     (out_keep),
  .chirp_start  (chirp_start),
  .write_half   (write_half),
  .half_busy    (half_busy),
  .beat_push    (beat_push),
  .data_in_ready(data_in_ready),
  .req_valid    (rc_wr.req_valid),
  .req_ready    (rc_wr.req_ready),
  .req          (rc_wr.req),
  .data_valid   (rc_wr.data_valid),
  .data_ready   (rc_wr.data_ready),
  .data_last    (rc_wr.data_last),
  .rsp_valid    (rc_wr.rsp_valid),
  .order_valid  (order_valid),
  .done         (done),
  .outstanding0 (outstanding[0]),
  .outstanding1 (outstanding[1]),
  .done_slot    (done_slot)
);
