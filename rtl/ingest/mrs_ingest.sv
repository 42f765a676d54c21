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

  mrs_cfg_if.unit    cfg,
  mrs_acq_if.ingest  acq,
  mrs_tone_if.ingest tone,
  mrs_hs_if.source   smp,
  mrs_evt_if.ingest  evt
);

  localparam int unsigned BUF_DEPTH = 2 ** BUF_ADDR_W;
  localparam int unsigned BEAT_W = AXIS_DATA_W + AXIS_USER_W + 1;
  localparam int unsigned GEN_BEAT_W = AXIS_USER_W + 1;

  logic                   stream_valid;
  logic                   stream_ready;
  logic [AXIS_DATA_W-1:0] stream_data;
  logic [AXIS_USER_W-1:0] stream_user;
  logic                   stream_last;
  logic                   gen_rst_n;
  logic                   gen_valid;
  logic                   gen_ready;
  logic [AXIS_USER_W-1:0] gen_user;
  logic                   gen_last;
  logic                   generator_owns;
  logic                   generator_owns_next;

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
  logic [ N_SAMP_MAX-1:0] line_flags          [2];
  logic                   job_valid;
  logic                   job_ready;
  job_t                   job;
  logic                   release_valid;
  logic                   release_half;
  logic                   unused_inputs;

  // The frame number is not needed here
  assign unused_inputs = ^acq.frame;

  // Take beats into a two-beat slice, so that the port's ready is a register.
  // The slice keeps its beats while the generator owns the input
  mrs_ingest_skid #(
    .WIDTH(BEAT_W)
  ) u_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .hold     (generator_owns_next),
    .in_valid (s_axis_tvalid),
    .in_ready (s_axis_tready),
    .in_data  ({s_axis_tdata, s_axis_tuser, s_axis_tlast}),
    .out_valid(stream_valid),
    .out_ready(stream_ready),
    .out_data ({stream_data, stream_user, stream_last})
  );

  // Generated beats pass a slice of their own, held empty outside a generated
  // frame so that an aborted frame leaves nothing behind. It takes no beat
  // before the second cycle after the grant, because until the generator has
  // seen gen_start it can still offer a beat of an aborted frame
  assign gen_rst_n = rst_n && generator_owns && generator_owns_next;

  mrs_ingest_skid #(
    .WIDTH(GEN_BEAT_W)
  ) u_gen_skid (
    .clk      (clk),
    .rst_n    (gen_rst_n),
    .hold     (1'b0),
    .in_valid (tone.gen_valid),
    .in_ready (tone.gen_ready),
    .in_data  ({tone.gen_user, tone.gen_last}),
    .out_valid(gen_valid),
    .out_ready(gen_ready),
    .out_data ({gen_user, gen_last})
  );

  // Select the input owner; generated beats carry zero samples
  assign beat_valid   = generator_owns ? gen_valid : stream_valid;
  assign beat_data    = generator_owns ? '0 : stream_data;
  assign beat_user    = generator_owns ? gen_user : stream_user;
  assign beat_last    = generator_owns ? gen_last : stream_last;
  assign stream_ready = beat_ready && !generator_owns;
  assign gen_ready    = beat_ready && generator_owns;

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
    .generator_owns     (generator_owns),
    .generator_owns_next(generator_owns_next),
    .gen_start          (tone.gen_start),
    .gen_slot           (tone.gen_slot),
    .tone_req_valid     (tone.req_valid),
    .tone_req           (tone.req),
    .tone_sum_valid     (tone.sum_valid),
    .tone_sum           (tone.sum),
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
