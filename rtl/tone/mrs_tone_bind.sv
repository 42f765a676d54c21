// Checker bind of the tone generator

bind mrs_tone mrs_tone_chk u_tone_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .gen_start       (tone.gen_start),
  .n_tx            (cfg.ctx[tone.gen_slot].n_tx),
  .n_loop          (cfg.ctx[tone.gen_slot].n_loop),
  .n_samp          (cfg.ctx[tone.gen_slot].n_samp),
  .gen_valid       (tone.gen_valid),
  .gen_ready       (tone.gen_ready),
  .gen_user        (tone.gen_user),
  .gen_last        (tone.gen_last),
  .req_valid       (tone.req_valid),
  .req             (tone.req),
  .sum_valid       (tone.sum_valid),
  .sum             (sum_q),
  .weight_read     (u_weight.read),
  .weight_read_set (u_weight.read_set),
  .weight_write    (u_weight.write),
  .weight_write_set(tbl.set)
);
