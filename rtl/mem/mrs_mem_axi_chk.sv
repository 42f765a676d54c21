// AXI master port checker

module mrs_mem_axi_chk
  import mrs_pkg::*;
(
  input logic                  clk,
  input logic                  axi_rst_n,
  input logic                  arvalid,
  input logic                  arready,
  input logic [  AXI_ID_W-1:0] arid,
  input logic [AXI_ADDR_W-1:0] araddr,
  input logic [ AXI_LEN_W-1:0] arlen,
  input logic [           2:0] arsize,
  input logic [           1:0] arburst,
  input logic                  awvalid,
  input logic                  awready,
  input logic [  AXI_ID_W-1:0] awid,
  input logic [AXI_ADDR_W-1:0] awaddr,
  input logic [ AXI_LEN_W-1:0] awlen,
  input logic [           2:0] awsize,
  input logic [           1:0] awburst,
  input logic                  wvalid,
  input logic                  wready,
  input logic [AXI_DATA_W-1:0] wdata,
  input logic [AXI_STRB_W-1:0] wstrb,
  input logic                  wlast,
  input logic                  bvalid,
  input logic                  bready,
  input logic                  rvalid,
  input logic                  rready,
  input logic                  rlast
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned PAGE_BEATS = 4096 / AXI_BEAT_BYTES;
  localparam int unsigned BEAT_LSB = $clog2(AXI_BEAT_BYTES);
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_LSB);
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [ COUNT_W-1:0] reads_q;
  logic [ COUNT_W-1:0] writes_q;
  logic [CREDIT_W-1:0] w_credit_q;
  logic                aw_wait_q;
  logic                aw_offer;

  // Count bursts in flight and W beats offered by write addresses
  assign aw_offer = awvalid && !aw_wait_q;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      reads_q    <= '0;
      writes_q   <= '0;
      w_credit_q <= '0;
      aw_wait_q  <= 1'b0;
    end else begin
      reads_q <= reads_q + COUNT_W'(arvalid && arready) - COUNT_W'(rvalid && rready && rlast);
      writes_q <= writes_q + COUNT_W'(awvalid && awready) - COUNT_W'(bvalid && bready);
      w_credit_q <= w_credit_q + (aw_offer ? CREDIT_W'(awlen) + 1'b1 : '0)
                    - CREDIT_W'(wvalid && wready);
      aw_wait_q <= awvalid && !awready;
    end
  end

  // Quiet while the port is in reset, ready for responses otherwise
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !axi_rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready);
  a_ready_out_of_reset :
  assert property (@(posedge clk) axi_rst_n && $past(axi_rst_n) |-> rready && bready);

  // Requests are held unchanged until accepted, across block resets too
  a_ar_held :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!axi_rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // INCR bursts of whole beats that stay inside one 4 KB page
  a_ar_form :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid |-> arsize == SIZE_BEAT && arburst == BURST_INCR && araddr[BEAT_LSB-1:0] == '0
                && (int'(araddr[11:BEAT_LSB]) + int'(arlen) < PAGE_BEATS));
  a_aw_form :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid |-> awsize == SIZE_BEAT && awburst == BURST_INCR && awaddr[BEAT_LSB-1:0] == '0
                && (int'(awaddr[11:BEAT_LSB]) + int'(awlen) < PAGE_BEATS));
  a_ar_id :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid |-> arid == ID_TILE_READ || arid == ID_SNAP_READ);
  a_aw_id :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid |-> awid == ID_RC_WRITE || awid == ID_DC_WRITE || awid == ID_RING_WRITE);

  // Strobes all set, or a filler beat of zeros
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    wvalid |-> wstrb == '1 || (wstrb == '0 && wdata == '0));

  // W beats never lead the write address of their burst
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!axi_rst_n) wvalid |-> w_credit_q != '0);

  // At most 32 bursts in flight each way
  a_read_limit :
  assert property (@(posedge clk) disable iff (!axi_rst_n) reads_q <= COUNT_W'(MAX_RD_OUTSTANDING));
  a_write_limit :
  assert property (@(posedge clk) disable iff (!axi_rst_n)
    writes_q <= COUNT_W'(MAX_WR_OUTSTANDING));

endmodule
