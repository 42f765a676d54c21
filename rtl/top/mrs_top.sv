// Motueka-RSP top level

module mrs_top
  import mrs_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   axi_rst_n,

  // Sample stream
  input  logic                   s_axis_tvalid,
  output logic                   s_axis_tready,
  input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
  input  logic [AXIS_USER_W-1:0] s_axis_tuser,
  input  logic                   s_axis_tlast,

  // Memory master
  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [AXI_ID_W-1:0]    m_axi_awid,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]   m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  output logic [AXI_DATA_W-1:0]  m_axi_wdata,
  output logic [AXI_STRB_W-1:0]  m_axi_wstrb,
  output logic                   m_axi_wlast,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  input  logic [AXI_ID_W-1:0]    m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  output logic [AXI_ID_W-1:0]    m_axi_arid,
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr,
  output logic [AXI_LEN_W-1:0]   m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,
  input  logic [AXI_ID_W-1:0]    m_axi_rid,
  input  logic [AXI_DATA_W-1:0]  m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,

  // Register port
  input  logic                   psel,
  input  logic                   penable,
  input  logic                   pwrite,
  input  logic [APB_ADDR_W-1:0]  paddr,
  input  logic [APB_DATA_W-1:0]  pwdata,
  input  logic [3:0]             pstrb,
  input  logic [2:0]             pprot,
  output logic [APB_DATA_W-1:0]  prdata,
  output logic                   pready,
  output logic                   pslverr,

  output logic                   irq
);

  // Register the block reset once per unit. Either reset input clears the
  // units from the next cycle on, and the AXI port guard also takes axi_rst_n
  // directly.
  localparam int unsigned UNITS = 14;

  logic ctrl_rst_n;
  logic ingest_rst_n;
  logic range_fft_rst_n;
  logic mem_rst_n;
  logic doppler_rst_n;
  logic cfar_rst_n;
  logic vel_rst_n;
  logic snap_rst_n;
  logic bf_rst_n;
  logic dml1_rst_n;
  logic dml2_rst_n;
  logic dmle_rst_n;
  logic pcw_rst_n;
  logic tone_rst_n;

  mrs_reset_reg #(
    .COPIES(UNITS)
  ) u_reset (
    .clk       (clk),
    .rst_n     (rst_n),
    .axi_rst_n (axi_rst_n),
    .unit_rst_n({ctrl_rst_n, ingest_rst_n, range_fft_rst_n, mem_rst_n, doppler_rst_n,
                 cfar_rst_n, vel_rst_n, snap_rst_n, bf_rst_n, dml1_rst_n, dml2_rst_n,
                 dmle_rst_n, pcw_rst_n, tone_rst_n})
  );

  // Links between units
  mrs_apb_if   apb ();
  mrs_axi_if   axi ();
  mrs_cfg_if   cfg ();
  mrs_tbl_if   tbl ();
  mrs_evt_if   evt ();
  mrs_acq_if   acq ();
  mrs_stage_if doppler_stage ();
  mrs_stage_if detect_stage ();
  mrs_stage_if angle_stage ();
  mrs_nci_if   nci ();
  mrs_vel_if   vel ();
  mrs_wr_if    rc_wr ();
  mrs_rd_if    tile_rd ();
  mrs_wr_if    dc_wr ();
  mrs_rd_if    snap_rd ();
  mrs_wr_if    ring_wr ();
  mrs_prod_if  prod ();
  mrs_tone_if  tone_link ();
  mrs_sig_if   sig ();

  mrs_hs_if #(.W($bits(mrs_smp_t))) smp (
    .clk  (clk),
    .rst_n(ingest_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_det_msg_t))) det (
    .clk  (clk),
    .rst_n(cfar_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_elem_t))) bf_elem (
    .clk  (clk),
    .rst_n(snap_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_elem_t))) dml_elem (
    .clk  (clk),
    .rst_n(snap_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_elem_t))) el_elem (
    .clk  (clk),
    .rst_n(snap_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_meta_t))) meta (
    .clk  (clk),
    .rst_n(snap_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_bf_res_t))) bf_res (
    .clk  (clk),
    .rst_n(bf_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_dml1_res_t))) dml1_res (
    .clk  (clk),
    .rst_n(dml1_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_dml2_res_t))) dml2_res (
    .clk  (clk),
    .rst_n(dml2_rst_n)
  );
  mrs_hs_if #(.W($bits(mrs_dmle_res_t))) dmle_res (
    .clk  (clk),
    .rst_n(dmle_rst_n)
  );

  // Register port
  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.paddr   = paddr;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign prdata      = apb.prdata;
  assign pready      = apb.pready;
  assign pslverr     = apb.pslverr;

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

  // Sequencer and registers
  mrs_ctrl u_ctrl (
    .clk          (clk),
    .rst_n        (ctrl_rst_n),
    .apb          (apb),
    .cfg          (cfg),
    .tbl          (tbl),
    .evt          (evt),
    .acq          (acq),
    .doppler_stage(doppler_stage),
    .detect_stage (detect_stage),
    .angle_stage  (angle_stage),
    .sig          (sig),
    .irq          (irq)
  );

  // Acquisition
  mrs_ingest u_ingest (
    .clk          (clk),
    .rst_n        (ingest_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .cfg          (cfg),
    .acq          (acq),
    .tone         (tone_link),
    .smp          (smp),
    .evt          (evt)
  );

  mrs_tone u_tone (
    .clk  (clk),
    .rst_n(tone_rst_n),
    .cfg  (cfg),
    .tbl  (tbl),
    .tone (tone_link)
  );

  mrs_range_fft u_range_fft (
    .clk  (clk),
    .rst_n(range_fft_rst_n),
    .cfg  (cfg),
    .tbl  (tbl),
    .smp  (smp),
    .rc_wr(rc_wr),
    .acq  (acq),
    .evt  (evt)
  );

  mrs_mem u_mem (
    .clk      (clk),
    .rst_n    (mem_rst_n),
    .axi_rst_n(axi_rst_n),
    .cfg      (cfg),
    .rc_wr    (rc_wr),
    .tile_rd  (tile_rd),
    .dc_wr    (dc_wr),
    .snap_rd  (snap_rd),
    .ring_wr  (ring_wr),
    .evt      (evt),
    .sig      (sig),
    .axi      (axi)
  );

  // Doppler and NCI
  mrs_doppler u_doppler (
    .clk    (clk),
    .rst_n  (doppler_rst_n),
    .cfg    (cfg),
    .tbl    (tbl),
    .stage  (doppler_stage),
    .tile_rd(tile_rd),
    .dc_wr  (dc_wr),
    .nci    (nci),
    .evt    (evt)
  );

  // Detection
  mrs_cfar u_cfar (
    .clk        (clk),
    .rst_n      (cfar_rst_n),
    .cfg        (cfg),
    .stage      (detect_stage),
    .angle_stage(angle_stage),
    .nci        (nci),
    .det        (det),
    .evt        (evt),
    .vel        (vel)
  );

  mrs_vel u_vel (
    .clk  (clk),
    .rst_n(vel_rst_n),
    .cfg  (cfg),
    .stage(detect_stage),
    .vel  (vel)
  );

  // Angle stage
  mrs_snap u_snap (
    .clk        (clk),
    .rst_n      (snap_rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .det        (det),
    .snap_rd    (snap_rd),
    .bf_elem    (bf_elem),
    .dml_elem   (dml_elem),
    .el_elem    (el_elem),
    .meta       (meta),
    .evt        (evt)
  );

  mrs_bf u_bf (
    .clk        (clk),
    .rst_n      (bf_rst_n),
    .angle_stage(angle_stage),
    .elem       (bf_elem),
    .res        (bf_res)
  );

  mrs_dml1 u_dml1 (
    .clk        (clk),
    .rst_n      (dml1_rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .elem       (dml_elem),
    .prod       (prod),
    .res        (dml1_res)
  );

  mrs_dml2 u_dml2 (
    .clk        (clk),
    .rst_n      (dml2_rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .prod       (prod),
    .res        (dml2_res)
  );

  mrs_dmle u_dmle (
    .clk        (clk),
    .rst_n      (dmle_rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .elem       (el_elem),
    .res        (dmle_res)
  );

  // Output
  mrs_pcw u_pcw (
    .clk        (clk),
    .rst_n      (pcw_rst_n),
    .cfg        (cfg),
    .angle_stage(angle_stage),
    .meta       (meta),
    .bf_res     (bf_res),
    .dml1_res   (dml1_res),
    .dml2_res   (dml2_res),
    .dmle_res   (dmle_res),
    .ring_wr    (ring_wr),
    .sig        (sig),
    .evt        (evt)
  );

endmodule
