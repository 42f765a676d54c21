// BFP encoder and decoder checker binds

bind mrs_bfp_enc mrs_bfp_enc_chk #(
  .LANES      (LANES),
  .TAG_W      (TAG_W),
  .DEPTH      (DEPTH),
  .PTR_W      (PTR_W),
  .BEAT_W     (BEAT_W),
  .MANT_WIDE_W(MANT_WIDE_W)
) u_bfp_enc_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .in_valid    (in_valid),
  .in_ready    (in_ready),
  .in_data     ({in_sample, in_tag}),
  .out_valid   (out_valid),
  .out_ready   (out_ready),
  .out_data    ({out_block, out_tag}),
  .advance     (advance),
  .accept      (accept),
  .wr_ptr      (wr_ptr),
  .read_now    (read_now),
  .rd_ptr      (rd_ptr),
  .rd_beat     (rd_beat),
  .block_done  (block_done),
  .fits        (fits),
  .scale_valid (scale_valid),
  .mul_valid   (mul_valid),
  .mant_wide   (mant_wide),
  .out_exp     (out_block.exp),
  .out_frac    (out_block.frac),
  .out_reserved(out_block.reserved)
);

bind mrs_bfp_dec mrs_bfp_dec_chk #(
  .TAG_W(TAG_W)
) u_bfp_dec_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .in_valid        (in_valid),
  .in_ready        (in_ready),
  .in_data         ({in_block, in_tag}),
  .out_valid       (out_valid),
  .out_ready       (out_ready),
  .out_data        ({out_sample, out_format_error, out_tag}),
  .out_sample      (out_sample),
  .out_format_error(out_format_error)
);
