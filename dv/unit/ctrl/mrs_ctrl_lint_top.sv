// Flat-port shell of the control unit for unit lint

module mrs_ctrl_lint_top
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Register port
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [APB_DATA_W-1:0] pwdata,
  input  logic [           3:0] pstrb,
  input  logic [           2:0] pprot,
  output logic [APB_DATA_W-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  output logic                  irq,

  // Configuration
  output mrs_cfg_t   [           1:0] ctx,
  output mrs_fstat_t [           1:0] fstat,
  output logic                        configured,
  output logic       [           3:0] owners,
  output logic       [           3:0] dc_owners,
  output logic       [AXI_ADDR_W-1:5] ring_base,
  output logic       [           4:0] ring_size_log,
  output logic       [          31:0] ring_tail,
  output logic       [          15:0] coal_count,
  output logic       [          23:0] coal_timeout,

  // Table port
  output logic                   tbl_wr,
  output logic [   TBL_ID_W-1:0] tbl_id,
  output logic                   tbl_set,
  output logic [TBL_INDEX_W-1:0] tbl_index,
  output logic [           31:0] tbl_data,

  // Events
  input logic [    31:0] events,
  input logic [N_RX-1:0] clip,
  input logic [    31:0] ring_head,

  // Stages
  input  logic                            acq_req,
  output logic                            acq_grant,
  output logic [FRAME_W-1:0]              acq_frame,
  output logic                            acq_slot,
  input  logic                            acq_done,
  input  logic                            acq_done_slot,
  input  logic                            acq_done_aborted,
  output logic [        2:0]              stage_start,
  output logic [        2:0][FRAME_W-1:0] stage_frame,
  output logic [        2:0]              stage_slot,
  output logic [        2:0]              stage_aborted,
  input  logic [        2:0]              stage_done
);

  mrs_apb_if apb ();
  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_evt_if evt ();
  mrs_acq_if acq ();
  mrs_stage_if doppler_stage ();
  mrs_stage_if detect_stage ();
  mrs_stage_if angle_stage ();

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

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign ctx[s]            = cfg.ctx[s];
    assign fstat[s]          = cfg.fstat[s];
    assign owners[2*s+:2]    = cfg.rc_owner[s];
    assign dc_owners[2*s+:2] = cfg.dc_owner[s];
  end
  assign configured = cfg.configured;
  assign ring_base = cfg.ring_base;
  assign ring_size_log = cfg.ring_size_log;
  assign ring_tail = cfg.ring_tail;
  assign coal_count = cfg.coal_count;
  assign coal_timeout = cfg.coal_timeout;

  assign tbl_wr = tbl.wr;
  assign tbl_id = tbl.id;
  assign tbl_set = tbl.set;
  assign tbl_index = tbl.index;
  assign tbl_data = tbl.data;

  assign evt.line_abort = events[0];
  assign evt.line_abort_slot = events[1];
  assign evt.stall = events[2];
  assign evt.discard = events[3];
  assign evt.interference = events[4];
  assign evt.line_done = events[5];
  assign evt.range_overflow = events[6];
  assign evt.range_overflow_slot = events[7];
  assign evt.rc_write_error = events[8];
  assign evt.rc_write_error_slot = events[9];
  assign evt.owner_refused = events[10];
  assign evt.doppler_overflow = events[11];
  assign evt.doppler_overflow_slot = events[12];
  assign evt.tile_read_error = events[13];
  assign evt.tile_read_error_slot = events[14];
  assign evt.dc_write_error = events[15];
  assign evt.dc_write_error_slot = events[16];
  assign evt.list_overflow = events[17];
  assign evt.snap_read_error = events[18];
  assign evt.ring_write_error = events[19];
  assign evt.ring_full = events[20];
  assign evt.records_irq = events[21];
  assign evt.frame_done = events[22];
  assign evt.clip = clip;
  assign evt.ring_head = ring_head;

  assign acq.req = acq_req;
  assign acq_grant = acq.grant;
  assign acq_frame = acq.frame;
  assign acq_slot = acq.slot;
  assign acq.done = acq_done;
  assign acq.done_slot = acq_done_slot;
  assign acq.done_aborted = acq_done_aborted;

  assign stage_start = {angle_stage.start, detect_stage.start, doppler_stage.start};
  assign stage_frame = {angle_stage.frame, detect_stage.frame, doppler_stage.frame};
  assign stage_slot = {angle_stage.slot, detect_stage.slot, doppler_stage.slot};
  assign stage_aborted = {angle_stage.aborted, detect_stage.aborted, doppler_stage.aborted};
  assign doppler_stage.done = stage_done[0];
  assign detect_stage.done = stage_done[1];
  assign angle_stage.done = stage_done[2];

  logic unused_events;
  assign unused_events = ^events[31:23];

  mrs_ctrl u_ctrl (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb          (apb),
    .cfg          (cfg),
    .tbl          (tbl),
    .evt          (evt),
    .acq          (acq),
    .doppler_stage(doppler_stage),
    .detect_stage (detect_stage),
    .angle_stage  (angle_stage),
    .irq          (irq)
  );

endmodule
