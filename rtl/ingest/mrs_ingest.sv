// Ingest and sample conditioning

module mrs_ingest
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Sample stream
  input  logic                   s_axis_tvalid,
  output logic                   s_axis_tready,
  input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
  input  logic [AXIS_USER_W-1:0] s_axis_tuser,
  input  logic                   s_axis_tlast,

  mrs_cfg_if.unit   cfg,
  mrs_acq_if.ingest acq,
  mrs_hs_if.source  smp,
  mrs_evt_if.ingest evt
);

  localparam int unsigned BUF_DEPTH = 2 ** BUF_ADDR_W;

  logic                   buf_we;
  logic [ BUF_ADDR_W-1:0] buf_waddr;
  logic [AXIS_DATA_W-1:0] buf_wdata;
  logic                   buf_re;
  logic [ BUF_ADDR_W-1:0] buf_raddr;
  logic [AXIS_DATA_W-1:0] buf_rdata;
  logic [ N_SAMP_MAX-1:0] line_flags    [2];
  logic                   job_valid;
  logic                   job_ready;
  job_t                   job;
  logic                   release_valid;
  logic                   release_half;
  logic                   unused_inputs;

  // The frame number is not needed here
  assign unused_inputs = ^acq.frame;

  // Stream checks and line capture
  mrs_ingest_rx u_rx (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tuser       (s_axis_tuser),
    .s_axis_tlast       (s_axis_tlast),
    .cfg                (cfg),
    .acq                (acq),
    .buf_we             (buf_we),
    .buf_waddr          (buf_waddr),
    .buf_wdata          (buf_wdata),
    .line_flags         (line_flags),
    .job_valid          (job_valid),
    .job_ready          (job_ready),
    .job                (job),
    .release_valid      (release_valid),
    .release_half       (release_half),
    .evt_discard        (evt.discard),
    .evt_stall          (evt.stall),
    .evt_line_abort     (evt.line_abort),
    .evt_line_abort_slot(evt.line_abort_slot),
    .evt_clip           (evt.clip)
  );

  // Two line halves of two samples per word
  mrs_ram_1r1w #(
    .DEPTH(BUF_DEPTH),
    .WIDTH(AXIS_DATA_W)
  ) u_line_buffer (
    .clk  (clk),
    .we   (buf_we),
    .waddr(buf_waddr),
    .wdata(buf_wdata),
    .re   (buf_re),
    .raddr(buf_raddr),
    .rdata(buf_rdata)
  );

  // DC removal, interference zeroing and taper
  mrs_ingest_cond u_cond (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job             (job),
    .line_flags      (line_flags),
    .release_valid   (release_valid),
    .release_half    (release_half),
    .buf_re          (buf_re),
    .buf_raddr       (buf_raddr),
    .buf_rdata       (buf_rdata),
    .smp             (smp),
    .evt_interference(evt.interference),
    .evt_line_done   (evt.line_done)
  );

endmodule
