// Sequencer and registers

module mrs_ctrl
  import mrs_pkg::*;
  import mrs_ctrl_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
         mrs_apb_if.slave apb,
         mrs_cfg_if.ctrl  cfg,
         mrs_tbl_if.ctrl  tbl,
         mrs_evt_if.ctrl  evt,
         mrs_acq_if.seq   acq,
         mrs_stage_if.seq doppler_stage,
         mrs_stage_if.seq detect_stage,
         mrs_stage_if.seq angle_stage,
         mrs_sig_if.ctrl  sig,
  output logic            irq
);

  mrs_cfg_t                                           pending;
  logic                                               armed;
  logic                                               configured;
  logic                                               angle_hold;
  logic                                               gen_pending;
  logic       [AXI_ADDR_W-1:RING_BASE_LSB]            ring_base;
  logic       [                       4:0]            ring_size_log;
  logic       [                      31:0]            ring_tail;
  logic       [                      15:0]            coal_count;
  logic       [                      23:0]            coal_timeout;

  logic                                               admit;
  logic                                               admit_generated;
  logic                                               admit_slot;
  mrs_cfg_t                                           ctx             [2];
  mrs_owner_e                                         rc_owner        [2];
  mrs_owner_e                                         dc_owner        [2];
  logic       [               FRAME_W-1:0]            frame_next;
  logic                                               acq_busy;
  logic                                               doppler_busy;
  logic                                               detect_busy;
  logic                                               angle_busy;
  logic       [                       1:0]            set_in_use;
  logic       [                      31:0]            status_flags;

  mrs_fstat_t                                         fstat           [2];
  logic       [               CNT_NUM-1:0][CNT_W-1:0] counters;
  logic       [                 IRQ_W-1:0]            irq_status;
  logic       [                 IRQ_W-1:0]            irq_enable_next;
  logic       [                 IRQ_W-1:0]            irq_clear;
  logic       [                 ERR_W-1:0]            err_status;
  logic       [                 ERR_W-1:0]            err_clear;
  logic       [                  N_RX-1:0]            clip_flags;
  logic       [                  N_RX-1:0]            clip_clear;
  mrs_stt_status_t                                    stt_status;
  logic       [               SIG_NUM-1:0][SIG_W-1:0] stt_sig;

  // Status word, completed with CONFIGURED and ARMED by the register file
  always_comb begin
    status_flags                  = '0;
    status_flags[ST_ACQ_BUSY]     = acq_busy;
    status_flags[ST_DOPPLER_BUSY] = doppler_busy;
    status_flags[ST_DETECT_BUSY]  = detect_busy;
    status_flags[ST_ANGLE_BUSY]   = angle_busy;
    status_flags[ST_RING_FULL]    = evt.ring_full;
    status_flags[ST_SET0_IN_USE]  = set_in_use[0];
    status_flags[ST_SET1_IN_USE]  = set_in_use[1];
    status_flags[ST_RC0_OWNER+:2] = rc_owner[0];
    status_flags[ST_RC1_OWNER+:2] = rc_owner[1];
    status_flags[ST_DC0_OWNER+:2] = dc_owner[0];
    status_flags[ST_DC1_OWNER+:2] = dc_owner[1];
  end

  // Register file
  mrs_ctrl_regs u_regs (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb            (apb),
    .tbl            (tbl),
    .admit          (admit),
    .admit_generated(admit_generated),
    .set_in_use     (set_in_use),
    .angle_busy     (angle_busy),
    .status_flags   (status_flags),
    .frame_next     (frame_next),
    .ring_head      (evt.ring_head),
    .irq_status     (irq_status),
    .err_status     (err_status),
    .clip_flags     (clip_flags),
    .counters       (counters),
    .stt_status     (stt_status),
    .stt_sig        (stt_sig),
    .irq_clear      (irq_clear),
    .err_clear      (err_clear),
    .clip_clear     (clip_clear),
    .irq_enable_next(irq_enable_next),
    .pending        (pending),
    .armed          (armed),
    .configured     (configured),
    .angle_hold     (angle_hold),
    .gen_pending    (gen_pending),
    .ring_base      (ring_base),
    .ring_size_log  (ring_size_log),
    .ring_tail      (ring_tail),
    .coal_count     (coal_count),
    .coal_timeout   (coal_timeout)
  );

  // Sequencer
  mrs_ctrl_seq u_seq (
    .clk            (clk),
    .rst_n          (rst_n),
    .configured     (configured),
    .armed          (armed),
    .angle_hold     (angle_hold),
    .gen_pending    (gen_pending),
    .pending        (pending),
    .acq            (acq),
    .doppler_stage  (doppler_stage),
    .detect_stage   (detect_stage),
    .angle_stage    (angle_stage),
    .sig            (sig),
    .admit          (admit),
    .admit_generated(admit_generated),
    .admit_slot     (admit_slot),
    .ctx            (ctx),
    .rc_owner       (rc_owner),
    .dc_owner       (dc_owner),
    .frame_next     (frame_next),
    .acq_busy       (acq_busy),
    .doppler_busy   (doppler_busy),
    .detect_busy    (detect_busy),
    .angle_busy     (angle_busy),
    .set_in_use     (set_in_use)
  );

  // Event status and counters
  mrs_ctrl_stat u_stat (
    .clk             (clk),
    .rst_n           (rst_n),
    .evt             (evt),
    .admit           (admit),
    .admit_slot      (admit_slot),
    .acq_done        (acq.done),
    .acq_done_slot   (acq.done_slot),
    .acq_done_aborted(acq.done_aborted),
    .irq_clear       (irq_clear),
    .err_clear       (err_clear),
    .clip_clear      (clip_clear),
    .irq_enable_next (irq_enable_next),
    .fstat           (fstat),
    .counters        (counters),
    .irq_status      (irq_status),
    .err_status      (err_status),
    .clip_flags      (clip_flags),
    .stt_status      (stt_status),
    .stt_sig         (stt_sig),
    .irq             (irq)
  );

  // Configuration outputs
  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign cfg.ctx[s]      = ctx[s];
    assign cfg.fstat[s]    = fstat[s];
    assign cfg.rc_owner[s] = rc_owner[s];
    assign cfg.dc_owner[s] = dc_owner[s];
  end

  assign cfg.configured    = configured;
  assign cfg.ring_base     = ring_base;
  assign cfg.ring_size_log = ring_size_log;
  assign cfg.ring_tail     = ring_tail;
  assign cfg.coal_count    = coal_count;
  assign cfg.coal_timeout  = coal_timeout;

endmodule
