// Port guard harness properties for simulation

module guard_sva
  import mrs_pkg::*;
#(
  parameter int unsigned LIMIT = 32,
  parameter int unsigned COUNT_W = 8,
  parameter int unsigned ORDER_W = 8
) (
  input logic                  clk,
  input logic                  rst_n,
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
  input logic                  rready,
  input logic                  bready,
  input logic [   ORDER_W-1:0] aw_seq,
  input logic [   ORDER_W-1:0] w_seq,
  input logic [   ORDER_W-1:0] w_ahead,
  input logic [ AXI_LEN_W-1:0] beat,
  input logic                  tracked,
  input logic [   ORDER_W-1:0] tracked_seq,
  input logic [ AXI_LEN_W-1:0] tracked_len,
  input logic [   COUNT_W-1:0] axi_reads,
  input logic [   COUNT_W-1:0] axi_writes,
  input logic                  old_ar,
  input logic                  old_aw,
  input logic                  old_beat,
  input logic [   COUNT_W-1:0] old_reads,
  input logic [   COUNT_W-1:0] old_writes,
  input logic [   COUNT_W-1:0] old_bursts,
  input logic                  in_reset,
  input logic                  stale_r,
  input logic                  stale_b,
  input logic                  r_valid,
  input logic                  b_valid,
  input logic                  recovered,
  input logic                  ar_ready,
  input logic                  aw_ready
);

  logic w_hs;

  assign w_hs = wvalid && wready;

  // W beats follow the write addresses in order, and WLAST ends each burst
  a_w_after_address : assert property (@(posedge clk) disable iff (!axi_rst_n)
    w_hs |-> w_ahead != '0);
  a_w_ahead : assert property (@(posedge clk) disable iff (!axi_rst_n) 32'(w_ahead) <= LIMIT + 1);
  a_wlast_presented : assert property (@(posedge clk) disable iff (!axi_rst_n)
    w_hs && w_seq == aw_seq |-> wlast == (beat == awlen));
  a_wlast_tracked : assert property (@(posedge clk) disable iff (!axi_rst_n)
    w_hs && tracked && w_seq == tracked_seq |-> wlast == (beat == tracked_len));

  // Port reset, outstanding counts and fixed fields
  a_port_reset : assert property (@(posedge clk)
    !axi_rst_n |-> !(arvalid || awvalid || wvalid || rready || bready));
  a_reads_max : assert property (@(posedge clk) disable iff (!axi_rst_n) 32'(axi_reads) <= LIMIT);
  a_writes_max : assert property (@(posedge clk) disable iff (!axi_rst_n)
    32'(axi_writes) <= LIMIT);
  a_fixed_fields : assert property (@(posedge clk) disable iff (!axi_rst_n)
    arsize == 3'd5 && awsize == 3'd5 && arburst == 2'b01 && awburst == 2'b01);

  // Requests on the port hold still until accepted
  a_ar_held : assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen}));
  a_aw_held : assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen}));
  a_w_held : assert property (@(posedge clk) disable iff (!axi_rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));

  // After a block reset nothing new before the old is finished, fillers for
  // owed beats, and no old response to a client
  a_no_new_read : assert property (@(posedge clk) disable iff (!axi_rst_n)
    arvalid && arready && rst_n && !old_ar |-> old_reads == '0);
  a_no_new_write : assert property (@(posedge clk) disable iff (!axi_rst_n)
    awvalid && awready && rst_n && !old_aw |-> old_writes == '0 && old_bursts == '0);
  a_filler : assert property (@(posedge clk) disable iff (!axi_rst_n)
    w_hs && !old_beat && (in_reset || old_bursts != '0) |-> wstrb == '0 && wdata == '0);
  a_recovered : assert property (@(posedge clk) disable iff (!axi_rst_n)
    recovered && rst_n |-> ar_ready && aw_ready);
  a_no_stale_read : assert property (@(posedge clk) disable iff (!axi_rst_n)
    stale_r |-> !r_valid);
  a_no_stale_write : assert property (@(posedge clk) disable iff (!axi_rst_n)
    stale_b |-> !b_valid);

endmodule

bind guard_formal guard_sva #(
  .LIMIT  (LIMIT),
  .COUNT_W(COUNT_W),
  .ORDER_W(ORDER_W)
) u_sva (
  .clk        (clk),
  .rst_n      (rst_n),
  .axi_rst_n  (axi_rst_n),
  .arvalid    (axi.arvalid),
  .arready    (axi.arready),
  .arid       (axi.arid),
  .araddr     (axi.araddr),
  .arlen      (axi.arlen),
  .arsize     (axi.arsize),
  .arburst    (axi.arburst),
  .awvalid    (axi.awvalid),
  .awready    (axi.awready),
  .awid       (axi.awid),
  .awaddr     (axi.awaddr),
  .awlen      (axi.awlen),
  .awsize     (axi.awsize),
  .awburst    (axi.awburst),
  .wvalid     (axi.wvalid),
  .wready     (axi.wready),
  .wdata      (axi.wdata),
  .wstrb      (axi.wstrb),
  .wlast      (axi.wlast),
  .rready     (axi.rready),
  .bready     (axi.bready),
  .aw_seq     (aw_seq_q),
  .w_seq      (w_seq_q),
  .w_ahead    (w_ahead),
  .beat       (beat_q),
  .tracked    (tracked_q),
  .tracked_seq(tracked_seq_q),
  .tracked_len(tracked_len_q),
  .axi_reads  (axi_reads_q),
  .axi_writes (axi_writes_q),
  .old_ar     (old_ar_q),
  .old_aw     (old_aw_q),
  .old_beat   (old_beat_q),
  .old_reads  (old_reads_q),
  .old_writes (old_writes_q),
  .old_bursts (old_bursts_q),
  .in_reset   (in_reset_q),
  .stale_r    (stale_r_q),
  .stale_b    (stale_b_q),
  .r_valid    (r_valid),
  .b_valid    (b_valid),
  .recovered  (recovered_q),
  .ar_ready   (ar_ready),
  .aw_ready   (aw_ready)
);
