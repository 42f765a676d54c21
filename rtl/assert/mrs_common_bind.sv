// Checker binds for shared blocks and links

bind mrs_fifo mrs_fifo_chk #(
  .DEPTH(DEPTH),
  .CNT_W(CNT_W)
) u_fifo_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .count    (count)
);

bind mrs_hs_if mrs_hs_chk #(
  .W(W)
) u_hs_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(valid),
  .ready(ready),
  .data (data)
);
