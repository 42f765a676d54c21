// Register port checker

module mrs_ctrl_regs_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       psel,
  input logic       penable,
  input logic       pready,
  input logic       pslverr,
  input logic       tbl_wr,
  input logic       irq,
  input logic [4:0] irq_status,
  input logic [4:0] irq_enable
);

  // Every access completes in its access phase outside reset
  a_pready :
  assert property (@(posedge clk) pready == rst_n);
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // One table write per APB access
  a_tbl_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr |=> !tbl_wr);

  // Level interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule
