// Register port checker

module mrs_ctrl_regs_chk
  import mrs_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                psel,
  input logic                penable,
  input logic                pwrite,
  input logic [        15:0] paddr,
  input logic [        31:0] pwdata,
  input logic [         3:0] pstrb,
  input logic                pready,
  input logic                pslverr,
  input logic [        31:0] prdata,
  input logic                tbl_wr,
  input logic [TBL_ID_W-1:0] tbl_id,
  input logic                angle_hold,
  input logic                angle_busy,
  input logic                irq,
  input logic [   IRQ_W-1:0] irq_status,
  input logic [   IRQ_W-1:0] irq_enable
);

  // One wait state: PREADY follows the first access cycle and nothing else
  a_pready_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready);
  a_pready_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pready) |=> !pready);

  // The decision reads a copy taken in the cycle before, so an access phase
  // must follow a cycle with PSEL high and keep the request of that cycle
  logic [52:0] request;
  assign request = {pwrite, paddr, pwdata, pstrb};

  a_access_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel));
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $stable(request));

  // Response only with PREADY
  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> (prdata == '0));

  // Register outputs are cleared by the first reset cycle
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !irq);

  // One table write per APB access
  a_tbl_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr |=> !tbl_wr);

  // Large tables are written only under the hold with the angle stage idle
  a_large_table_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr && (tbl_id inside {TBL_DIRECTION, TBL_PAIR, TBL_EL_DIRECTION, TBL_EL_PAIR})
    |-> angle_hold && !angle_busy);

  // Level interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

endmodule
