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
  localparam int unsigned BEAT_W = AXIS_DATA_W + AXIS_USER_W + 1;

  logic                   beat_valid;
  logic                   beat_ready;
  logic [AXIS_DATA_W-1:0] beat_data;
  logic [AXIS_USER_W-1:0] beat_user;
  logic                   beat_last;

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

  // Take beats into a two-beat slice, so that the port's ready is a register
  mrs_ingest_skid #(
    .WIDTH(BEAT_W)
  ) u_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (s_axis_tvalid),
    .in_ready (s_axis_tready),
    .in_data  ({s_axis_tdata, s_axis_tuser, s_axis_tlast}),
    .out_valid(beat_valid),
    .out_ready(beat_ready),
    .out_data ({beat_data, beat_user, beat_last})
  );

  // Stream checks and line capture
  mrs_ingest_rx u_rx (
    .clk                (clk),
    .rst_n              (rst_n),
    .beat_valid         (beat_valid),
    .beat_ready         (beat_ready),
    .beat_data          (beat_data),
    .beat_user          (beat_user),
    .beat_last          (beat_last),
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
