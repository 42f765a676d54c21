// Flat-port shell of the point-cloud writer for unit lint

module mrs_pcw_lint_top
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Configuration
  input mrs_cfg_t   [           1:0] ctx,
  input mrs_fstat_t [           1:0] fstat,
  input logic                        configured,
  input logic       [           7:0] owners,
  input logic       [AXI_ADDR_W-1:5] ring_base,
  input logic       [           4:0] ring_size_log,
  input logic       [          31:0] ring_tail,
  input logic       [          15:0] coal_count,
  input logic       [          23:0] coal_timeout,

  // Angle stage
  input  logic               stage_start,
  input  logic [FRAME_W-1:0] stage_frame,
  input  logic               stage_slot,
  input  logic               stage_aborted,
  output logic               stage_done,

  // Results
  input  logic          meta_valid,
  output logic          meta_ready,
  input  mrs_meta_t     meta_data,
  input  logic          bf_valid,
  output logic          bf_ready,
  input  mrs_bf_res_t   bf_data,
  input  logic          dml1_valid,
  output logic          dml1_ready,
  input  mrs_dml1_res_t dml1_data,
  input  logic          dml2_valid,
  output logic          dml2_ready,
  input  mrs_dml2_res_t dml2_data,

  // Ring writes
  output logic                       req_valid,
  input  logic                       req_ready,
  output mrs_mreq_t                  req,
  output logic                       data_valid,
  input  logic                       data_ready,
  output logic      [AXI_DATA_W-1:0] data,
  output logic                       data_last,
  input  logic                       rsp_valid,
  input  logic                       rsp_error,
  input  logic      [           3:0] rsp_tag,

  // Events
  output logic        ring_write_error,
  output logic        ring_full,
  output logic        records_irq,
  output logic        frame_done,
  output logic [31:0] ring_head
);

  mrs_cfg_if cfg ();
  mrs_stage_if angle_stage ();
  mrs_wr_if ring_wr ();
  mrs_evt_if evt ();

  mrs_hs_if #(
    .W($bits(mrs_meta_t))
  ) meta (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_bf_res_t))
  ) bf_res (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml1_res_t))
  ) dml1_res (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml2_res_t))
  ) dml2_res (
    .clk  (clk),
    .rst_n(rst_n)
  );

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign cfg.ctx[s]      = ctx[s];
    assign cfg.fstat[s]    = fstat[s];
    assign cfg.rc_owner[s] = mrs_owner_e'(owners[2*s+:2]);
    assign cfg.dc_owner[s] = mrs_owner_e'(owners[4+2*s+:2]);
  end
  assign cfg.configured            = configured;
  assign cfg.ring_base             = ring_base;
  assign cfg.ring_size_log         = ring_size_log;
  assign cfg.ring_tail             = ring_tail;
  assign cfg.coal_count            = coal_count;
  assign cfg.coal_timeout          = coal_timeout;

  assign angle_stage.start         = stage_start;
  assign angle_stage.frame         = stage_frame;
  assign angle_stage.slot          = stage_slot;
  assign angle_stage.aborted       = stage_aborted;
  assign stage_done                = angle_stage.done;

  assign meta.valid                = meta_valid;
  assign meta.data                 = meta_data;
  assign meta_ready                = meta.ready;
  assign bf_res.valid              = bf_valid;
  assign bf_res.data               = bf_data;
  assign bf_ready                  = bf_res.ready;
  assign dml1_res.valid            = dml1_valid;
  assign dml1_res.data             = dml1_data;
  assign dml1_ready                = dml1_res.ready;
  assign dml2_res.valid            = dml2_valid;
  assign dml2_res.data             = dml2_data;
  assign dml2_ready                = dml2_res.ready;

  assign req_valid                 = ring_wr.req_valid;
  assign ring_wr.req_ready         = req_ready;
  assign req                       = ring_wr.req;
  assign data_valid                = ring_wr.data_valid;
  assign ring_wr.data_ready        = data_ready;
  assign data                      = ring_wr.data;
  assign data_last                 = ring_wr.data_last;
  assign ring_wr.rsp_valid         = rsp_valid;
  assign ring_wr.rsp_error         = rsp_error;
  assign ring_wr.rsp_tag           = rsp_tag;

  assign ring_write_error          = evt.ring_write_error;
  assign ring_full                 = evt.ring_full;
  assign records_irq               = evt.records_irq;
  assign frame_done                = evt.frame_done;
  assign ring_head                 = evt.ring_head;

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
  assign evt.owner_refused         = 1'b0;
  assign evt.doppler_overflow      = 1'b0;
  assign evt.doppler_overflow_slot = 1'b0;
  assign evt.tile_read_error       = 1'b0;
  assign evt.tile_read_error_slot  = 1'b0;
  assign evt.dc_write_error        = 1'b0;
  assign evt.dc_write_error_slot   = 1'b0;
  assign evt.list_overflow         = 1'b0;
  assign evt.snap_read_error       = 1'b0;

  logic unused_links;
  assign unused_links = ^{cfg.ctx[0], cfg.ctx[1], cfg.configured,
                          cfg.rc_owner[0], cfg.rc_owner[1], cfg.dc_owner[0], cfg.dc_owner[1],
                          cfg.ring_base, evt.line_abort, evt.line_abort_slot, evt.stall,
                          evt.discard, evt.clip, evt.interference, evt.line_done,
                          evt.range_overflow, evt.range_overflow_slot, evt.rc_write_error,
                          evt.rc_write_error_slot, evt.owner_refused, evt.doppler_overflow,
                          evt.doppler_overflow_slot, evt.tile_read_error,
                          evt.tile_read_error_slot, evt.dc_write_error,
                          evt.dc_write_error_slot, evt.list_overflow, evt.snap_read_error,
                          meta.clk, meta.rst_n, bf_res.clk, bf_res.rst_n, dml1_res.clk,
                          dml1_res.rst_n, dml2_res.clk, dml2_res.rst_n};

  mrs_pcw u_pcw (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .angle_stage(angle_stage),
    .meta       (meta),
    .bf_res     (bf_res),
    .dml1_res   (dml1_res),
    .dml2_res   (dml2_res),
    .ring_wr    (ring_wr),
    .evt        (evt)
  );

endmodule
