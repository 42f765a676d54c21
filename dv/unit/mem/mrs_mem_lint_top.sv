// Flat-port shell of the memory engine for unit lint

module mrs_mem_lint_top
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic axi_rst_n,

  // Configuration
  input mrs_cfg_t [           1:0] ctx,
  input logic     [           7:0] owners,
  input logic     [AXI_ADDR_W-1:5] ring_base,
  input logic     [           4:0] ring_size_log,

  // Write clients: range cube, Doppler cube, ring
  input  logic      [2:0]                 wr_req_valid,
  output logic      [2:0]                 wr_req_ready,
  input  mrs_mreq_t [2:0]                 wr_req,
  input  logic      [2:0]                 wr_data_valid,
  output logic      [2:0]                 wr_data_ready,
  input  logic      [2:0][AXI_DATA_W-1:0] wr_data,
  input  logic      [2:0]                 wr_data_last,
  output logic      [2:0]                 wr_rsp_valid,
  output logic      [2:0]                 wr_rsp_error,
  output logic      [2:0][           3:0] wr_rsp_tag,

  // Read clients: tiles, snapshots
  input  logic      [1:0]                 rd_req_valid,
  output logic      [1:0]                 rd_req_ready,
  input  mrs_mreq_t [1:0]                 rd_req,
  output logic      [1:0]                 rd_data_valid,
  output logic      [1:0][AXI_DATA_W-1:0] rd_data,
  output logic      [1:0]                 rd_data_error,
  output logic      [1:0]                 rd_data_last,
  output logic      [1:0][           3:0] rd_data_tag,

  output logic owner_refused,

  // Memory master
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [  AXI_ID_W-1:0] m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [ AXI_LEN_W-1:0] m_axi_awlen,
  output logic [           2:0] m_axi_awsize,
  output logic [           1:0] m_axi_awburst,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [  AXI_ID_W-1:0] m_axi_bid,
  input  logic [           1:0] m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [  AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [ AXI_LEN_W-1:0] m_axi_arlen,
  output logic [           2:0] m_axi_arsize,
  output logic [           1:0] m_axi_arburst,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [  AXI_ID_W-1:0] m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [           1:0] m_axi_rresp,
  input  logic                  m_axi_rlast
);

  mrs_cfg_if cfg ();
  mrs_evt_if evt ();
  mrs_axi_if axi ();
  mrs_wr_if rc_wr ();
  mrs_wr_if dc_wr ();
  mrs_wr_if ring_wr ();
  mrs_rd_if tile_rd ();
  mrs_rd_if snap_rd ();

  // Configuration
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign cfg.ctx[s]      = ctx[s];
    assign cfg.fstat[s]    = '0;
    assign cfg.rc_owner[s] = mrs_owner_e'(owners[2*s+:2]);
    assign cfg.dc_owner[s] = mrs_owner_e'(owners[4+2*s+:2]);
  end
  assign cfg.configured    = 1'b1;
  assign cfg.ring_base     = ring_base;
  assign cfg.ring_size_log = ring_size_log;
  assign cfg.ring_tail     = '0;
  assign cfg.coal_count    = '0;
  assign cfg.coal_timeout  = '0;

  // Write clients
  assign rc_wr.req_valid    = wr_req_valid[0];
  assign rc_wr.req          = wr_req[0];
  assign rc_wr.data_valid   = wr_data_valid[0];
  assign rc_wr.data         = wr_data[0];
  assign rc_wr.data_last    = wr_data_last[0];
  assign wr_req_ready[0]    = rc_wr.req_ready;
  assign wr_data_ready[0]   = rc_wr.data_ready;
  assign wr_rsp_valid[0]    = rc_wr.rsp_valid;
  assign wr_rsp_error[0]    = rc_wr.rsp_error;
  assign wr_rsp_tag[0]      = rc_wr.rsp_tag;
  assign dc_wr.req_valid    = wr_req_valid[1];
  assign dc_wr.req          = wr_req[1];
  assign dc_wr.data_valid   = wr_data_valid[1];
  assign dc_wr.data         = wr_data[1];
  assign dc_wr.data_last    = wr_data_last[1];
  assign wr_req_ready[1]    = dc_wr.req_ready;
  assign wr_data_ready[1]   = dc_wr.data_ready;
  assign wr_rsp_valid[1]    = dc_wr.rsp_valid;
  assign wr_rsp_error[1]    = dc_wr.rsp_error;
  assign wr_rsp_tag[1]      = dc_wr.rsp_tag;
  assign ring_wr.req_valid  = wr_req_valid[2];
  assign ring_wr.req        = wr_req[2];
  assign ring_wr.data_valid = wr_data_valid[2];
  assign ring_wr.data       = wr_data[2];
  assign ring_wr.data_last  = wr_data_last[2];
  assign wr_req_ready[2]    = ring_wr.req_ready;
  assign wr_data_ready[2]   = ring_wr.data_ready;
  assign wr_rsp_valid[2]    = ring_wr.rsp_valid;
  assign wr_rsp_error[2]    = ring_wr.rsp_error;
  assign wr_rsp_tag[2]      = ring_wr.rsp_tag;

  // Read clients
  assign tile_rd.req_valid = rd_req_valid[0];
  assign tile_rd.req       = rd_req[0];
  assign rd_req_ready[0]   = tile_rd.req_ready;
  assign rd_data_valid[0]  = tile_rd.data_valid;
  assign rd_data[0]        = tile_rd.data;
  assign rd_data_error[0]  = tile_rd.data_error;
  assign rd_data_last[0]   = tile_rd.data_last;
  assign rd_data_tag[0]    = tile_rd.data_tag;
  assign snap_rd.req_valid = rd_req_valid[1];
  assign snap_rd.req       = rd_req[1];
  assign rd_req_ready[1]   = snap_rd.req_ready;
  assign rd_data_valid[1]  = snap_rd.data_valid;
  assign rd_data[1]        = snap_rd.data;
  assign rd_data_error[1]  = snap_rd.data_error;
  assign rd_data_last[1]   = snap_rd.data_last;
  assign rd_data_tag[1]    = snap_rd.data_tag;

  assign owner_refused = evt.owner_refused;

  // Memory master
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;

  // Links of other units, tied off in this shell
  assign evt.line_abort            = 1'b0;
  assign evt.line_abort_slot       = 1'b0;
  assign evt.stall                 = 1'b0;
  assign evt.discard               = 1'b0;
  assign evt.clip                  = '0;
  assign evt.interference          = 1'b0;
  assign evt.line_done             = 1'b0;
  assign evt.range_overflow        = 1'b0;
  assign evt.range_overflow_slot   = 1'b0;
  assign evt.rc_write_error        = 1'b0;
  assign evt.rc_write_error_slot   = 1'b0;
  assign evt.doppler_overflow      = 1'b0;
  assign evt.doppler_overflow_slot = 1'b0;
  assign evt.tile_read_error       = 1'b0;
  assign evt.tile_read_error_slot  = 1'b0;
  assign evt.dc_write_error        = 1'b0;
  assign evt.dc_write_error_slot   = 1'b0;
  assign evt.list_overflow         = 1'b0;
  assign evt.snap_read_error       = 1'b0;
  assign evt.ring_write_error      = 1'b0;
  assign evt.ring_full             = 1'b0;
  assign evt.records_irq           = 1'b0;
  assign evt.frame_done            = 1'b0;
  assign evt.ring_head             = '0;

  logic unused_links;
  assign unused_links = ^{cfg.fstat[0], cfg.fstat[1], cfg.configured,
                          cfg.ring_tail, cfg.coal_count, cfg.coal_timeout, evt.line_abort,
                          evt.line_abort_slot, evt.stall, evt.discard, evt.clip,
                          evt.interference, evt.line_done, evt.range_overflow,
                          evt.range_overflow_slot, evt.rc_write_error, evt.rc_write_error_slot,
                          evt.doppler_overflow, evt.doppler_overflow_slot, evt.tile_read_error,
                          evt.tile_read_error_slot, evt.dc_write_error, evt.dc_write_error_slot,
                          evt.list_overflow, evt.snap_read_error, evt.ring_write_error,
                          evt.ring_full, evt.records_irq, evt.frame_done, evt.ring_head};

  mrs_mem u_mem (
    .clk      (clk),
    .rst_n    (rst_n),
    .axi_rst_n(axi_rst_n),
    .cfg      (cfg),
    .rc_wr    (rc_wr),
    .tile_rd  (tile_rd),
    .dc_wr    (dc_wr),
    .snap_rd  (snap_rd),
    .ring_wr  (ring_wr),
    .evt      (evt),
    .axi      (axi)
  );

endmodule
