// Control unit testbench

module tb_ctrl;
  import mrs_pkg::*;

  `include "tb_ctrl_map.svh"

  localparam int MAXF = 8192;
  localparam int DOPPLER = 0;
  localparam int DETECT = 1;
  localparam int ANGLE = 2;

  // Clock, reset inputs of the block and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic axi_rst_n = 1'b1;
  logic block_rst_n;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  // Block reset as the top level registers it
  // Hold the checkers off until the reset register has been loaded, because
  // it starts from a random value
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  mrs_reset_reg u_reset (
    .clk       (clk),
    .rst_n     (rst_n),
    .axi_rst_n (axi_rst_n),
    .unit_rst_n(block_rst_n)
  );

  mrs_apb_if apb ();
  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_evt_if evt ();
  mrs_acq_if acq ();
  mrs_stage_if doppler_stage ();
  mrs_stage_if detect_stage ();
  mrs_stage_if angle_stage ();
  mrs_sig_if sig ();
  logic irq;

  mrs_ctrl u_dut (
    .clk          (clk),
    .rst_n        (block_rst_n),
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

  // Stage ports gathered by stage number
  logic [        2:0] st_start;
  logic [        2:0] st_done;
  logic [FRAME_W-1:0] st_frame   [3];
  logic [        2:0] st_slot;
  logic [        2:0] st_aborted;

  assign st_start           = {angle_stage.start, detect_stage.start, doppler_stage.start};
  assign st_frame[0]        = doppler_stage.frame;
  assign st_frame[1]        = detect_stage.frame;
  assign st_frame[2]        = angle_stage.frame;
  assign st_slot            = {angle_stage.slot, detect_stage.slot, doppler_stage.slot};
  assign st_aborted         = {angle_stage.aborted, detect_stage.aborted, doppler_stage.aborted};
  assign doppler_stage.done = st_done[0];
  assign detect_stage.done  = st_done[1];
  assign angle_stage.done   = st_done[2];

  task automatic fail(input string msg);
    errors++;
    $display("[%0t] ERROR: %s", $time, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stand-ins for ingest, the range FFT and the stage units, which share the
  // block reset
  // ---------------------------------------------------------------------------

  bit ingest_auto = 0;
  int frames_to_send = 0;
  int ingest_gap_max = 20;
  int abort_percent = 0;
  int acq_delay_max = 40;
  int stage_delay_max     [3] = '{30, 10, 60};
  int stage_delay_min     [3] = '{0, 0, 0};
  bit manual_req = 0;
  bit manual_generated = 0;
  bit serve_selftest = 0;

  typedef struct {
    bit     slot;
    bit     aborted;
    longint due;
  } acq_end_t;

  acq_end_t acq_queue      [$];
  int       stage_countdown[3] = '{-1, -1, -1};

  // Frame starts and admission. With serve_selftest set, a pending self-test
  // request turns the request into one for a generated frame, also while a
  // frame start waits for its slot.
  initial begin
    acq.req = 1'b0;
    acq.req_generated = 1'b0;
    forever begin
      @(negedge clk);
      if (!block_rst_n) begin
        acq.req = manual_req;
        acq.req_generated = manual_req && manual_generated;
      end else if (manual_req) begin
        acq.req = 1'b1;
        acq.req_generated = manual_generated;
      end else if (ingest_auto && frames_to_send > 0) begin
        repeat ($urandom_range(ingest_gap_max, 0)) @(negedge clk);
        if (block_rst_n && ingest_auto) begin
          acq.req = 1'b1;
          acq.req_generated = serve_selftest && acq.gen_pending;
          #2;
          while (!acq.grant && block_rst_n) begin
            @(negedge clk);
            acq.req_generated = serve_selftest && acq.gen_pending;
            #2;
          end
          @(negedge clk);
          acq.req = 1'b0;
          acq.req_generated = 1'b0;
        end
      end else begin
        acq.req = 1'b0;
        acq.req_generated = 1'b0;
      end
    end
  end

  // End of acquisition, in admission order
  always @(negedge clk) begin
    #2;
    if (!block_rst_n) begin
      acq_queue.delete();
    end else if (acq.grant) begin
      acq_end_t e;
      e.slot    = acq.slot;
      e.aborted = ($urandom_range(99, 0) < abort_percent);
      e.due     = cycle + 1 + $urandom_range(acq_delay_max, 0);
      acq_queue.push_back(e);
    end
  end

  initial begin
    acq.done         = 1'b0;
    acq.done_slot    = 1'b0;
    acq.done_aborted = 1'b0;
    forever begin
      @(negedge clk);
      acq.done = 1'b0;
      if (block_rst_n && acq_queue.size() > 0 && acq_queue[0].due <= cycle) begin
        acq.done         = 1'b1;
        acq.done_slot    = acq_queue[0].slot;
        acq.done_aborted = acq_queue[0].aborted;
        acq_queue.pop_front();
      end
    end
  end

  // Stage units answer done a random time after start
  for (genvar x = 0; x < 3; x++) begin : g_unit
    initial begin
      st_done[x] = 1'b0;
      forever begin
        @(negedge clk);
        st_done[x] = 1'b0;
        if (block_rst_n && stage_countdown[x] == 0) begin
          st_done[x] = 1'b1;
          stage_countdown[x] = -1;
        end else if (stage_countdown[x] > 0) begin
          stage_countdown[x]--;
        end
        #2;
        if (!block_rst_n) begin
          stage_countdown[x] = -1;
        end else if (st_start[x]) begin
          stage_countdown[x] = $urandom_range(stage_delay_max[x], stage_delay_min[x]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------

  bit events_random = 0;
  int event_rate = 10;

  typedef struct packed {
    logic            line_abort;
    logic            line_abort_slot;
    logic            stall;
    logic            discard;
    logic [N_RX-1:0] clip;
    logic            interference;
    logic            line_done;
    logic            range_overflow;
    logic            range_overflow_slot;
    logic            rc_write_error;
    logic            rc_write_error_slot;
    logic            owner_refused;
    logic            doppler_overflow;
    logic            doppler_overflow_slot;
    logic            tile_read_error;
    logic            tile_read_error_slot;
    logic            dc_write_error;
    logic            dc_write_error_slot;
    logic            tile_format_error;
    logic            tile_format_error_slot;
    logic            list_overflow;
    logic            snap_read_error;
    logic            snap_format_error;
    logic            ring_write_error;
    logic            ring_full;
    logic            records_irq;
    logic            frame_done;
  } events_t;

  events_t ev_drive = '0;
  logic [31:0] ring_head_drive = '0;

  // Self-test results, random only in the self-test steps
  bit stt_random = 0;
  logic stt_valid_drive = 1'b0;
  mrs_stt_status_t stt_status_drive = '0;
  logic [SIG_NUM-1:0][SIG_W-1:0] stt_sig_drive = '0;

  function automatic bit chance();
    return $urandom_range(999, 0) < event_rate;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (events_random) begin
        ev_drive.line_abort            = chance();
        ev_drive.line_abort_slot       = 1'($urandom);
        ev_drive.stall                 = chance();
        ev_drive.discard               = chance();
        ev_drive.clip                  = chance() ? N_RX'(1 << $urandom_range(N_RX - 1, 0)) : '0;
        ev_drive.interference          = chance();
        ev_drive.line_done             = chance();
        ev_drive.range_overflow        = chance();
        ev_drive.range_overflow_slot   = 1'($urandom);
        ev_drive.rc_write_error        = chance();
        ev_drive.rc_write_error_slot   = 1'($urandom);
        ev_drive.owner_refused         = chance();
        ev_drive.doppler_overflow      = chance();
        ev_drive.doppler_overflow_slot = 1'($urandom);
        ev_drive.tile_read_error       = chance();
        ev_drive.tile_read_error_slot  = 1'($urandom);
        ev_drive.dc_write_error        = chance();
        ev_drive.dc_write_error_slot   = 1'($urandom);
        ev_drive.tile_format_error     = chance();
        ev_drive.tile_format_error_slot = 1'($urandom);
        ev_drive.list_overflow         = chance();
        ev_drive.snap_read_error       = chance();
        ev_drive.snap_format_error     = chance();
        ev_drive.ring_write_error      = chance();
        ev_drive.ring_full             = chance();
        ev_drive.records_irq           = chance();
        ev_drive.frame_done            = chance();
        if (chance()) begin
          ring_head_drive = ring_head_drive + 1;
        end
      end
      if (stt_random) begin
        stt_valid_drive  = chance();
        stt_status_drive = mrs_stt_status_t'($urandom);
        stt_sig_drive    = {$urandom, $urandom, $urandom};
      end
    end
  end

  always_comb begin
    evt.line_abort            = ev_drive.line_abort;
    evt.line_abort_slot       = ev_drive.line_abort_slot;
    evt.stall                 = ev_drive.stall;
    evt.discard               = ev_drive.discard;
    evt.clip                  = ev_drive.clip;
    evt.interference          = ev_drive.interference;
    evt.line_done             = ev_drive.line_done;
    evt.range_overflow        = ev_drive.range_overflow;
    evt.range_overflow_slot   = ev_drive.range_overflow_slot;
    evt.rc_write_error        = ev_drive.rc_write_error;
    evt.rc_write_error_slot   = ev_drive.rc_write_error_slot;
    evt.owner_refused         = ev_drive.owner_refused;
    evt.doppler_overflow      = ev_drive.doppler_overflow;
    evt.doppler_overflow_slot = ev_drive.doppler_overflow_slot;
    evt.tile_read_error       = ev_drive.tile_read_error;
    evt.tile_read_error_slot  = ev_drive.tile_read_error_slot;
    evt.dc_write_error        = ev_drive.dc_write_error;
    evt.dc_write_error_slot   = ev_drive.dc_write_error_slot;
    evt.tile_format_error     = ev_drive.tile_format_error;
    evt.tile_format_error_slot = ev_drive.tile_format_error_slot;
    evt.list_overflow         = ev_drive.list_overflow;
    evt.snap_read_error       = ev_drive.snap_read_error;
    evt.snap_format_error     = ev_drive.snap_format_error;
    evt.ring_write_error      = ev_drive.ring_write_error;
    evt.ring_full             = ev_drive.ring_full;
    evt.records_irq           = ev_drive.records_irq;
    evt.frame_done            = ev_drive.frame_done;
    evt.ring_head             = ring_head_drive;
    evt.stt_valid             = stt_valid_drive;
    evt.stt_status            = stt_status_drive;
    evt.stt_sig               = stt_sig_drive;
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  initial begin
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
  end

  // Start the setup phase at the next falling edge and the access phase one
  // cycle later. The transfer ends at the first rising edge with PREADY high.
  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = write ? strb : 4'h0;
    apb.pprot   = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    #1;
    while (!apb.pready) begin
      @(negedge clk);
      #1;
    end
    rdata = apb.prdata;
    err   = apb.pslverr;
    @(posedge clk);
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF, input int expect_err = -1);
    logic [31:0] rdata;
    logic err;
    apb_xfer(1'b1, addr, wdata, strb, rdata, err);
    if (expect_err >= 0 && err !== expect_err[0]) begin
      fail($sformatf("write 0x%03h: PSLVERR %0b, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata,
                          input int expect_err = -1);
    logic err;
    apb_xfer(1'b0, addr, '0, 4'h0, rdata, err);
    if (expect_err >= 0 && err !== expect_err[0]) begin
      fail($sformatf("read 0x%03h: PSLVERR %0b, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    apb_read(addr, rdata, 0);
    if (rdata !== value) begin
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, value));
    end
  endtask

  `include "tb_ctrl_model.svh"

  `include "tb_ctrl_steps.svh"

  `include "tb_ctrl_dmle.svh"

  `include "tb_ctrl_vel.svh"

  `include "tb_ctrl_stt.svh"

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("tb_ctrl: seed %0d", seed);

    reset_block(4);
    step_first_cycle_access();
    step_reset_values();
    step_dmle_reset_values();
    step_vel_reset_values();
    step_read_only();
    step_read_write();
    step_tables();
    step_commit();
    step_frames();
    step_same_cycle();
    step_angle_hold();
    step_interrupts();
    step_cube_format();
    step_format_errors();
    step_ddm_registers();
    step_ddm_commit_check();
    step_ddm_waiting_frame();
    step_dmle_registers();
    step_dmle_commit_check();
    step_dmle_contexts();
    step_dmle_tables();
    step_vel_registers();
    step_vel_commit_check();
    step_vel_contexts();
    step_vel_long_detection();
    step_stt_reset_values();
    step_stt_registers();
    step_stt_commit_check();
    step_stt_table();
    step_stt_request();
    step_stt_same_cycle();
    step_stt_waiting_frame();
    step_stt_stream_count();
    step_stt_results();
    step_stt_reset();
    step_stt_traffic();
    step_reset_traffic();

    $display(
      "coverage: same-cycle write %0d, same-cycle commit %0d, W1C against event %0d, table set in use %0d, admission stalls %0d, aborted stage starts %0d",
      cov_same_cycle_write, cov_same_cycle_commit, cov_w1c_vs_event, cov_tbl_in_use,
      cov_admit_stall, cov_aborted_stages);
    $display("coverage: elevation table writes %0d accepted, %0d refused", cov_el_table_writes,
             cov_el_table_refused);
    $display(
      "coverage: velocity disambiguation commits %0d accepted, %0d refused, Doppler starts held by detection %0d",
      cov_vel_accepted, cov_vel_refused, cov_doppler_after_detect);
    $display(
      "coverage: generated admissions %0d, self-test requests in a stream admission cycle %0d, in a generated admission cycle %0d, while pending %0d",
      cov_gen_admissions, cov_selftest_stream_cycle, cov_selftest_gen_cycle,
      cov_selftest_while_pending);
    $display(
      "coverage: self-test commits %0d accepted, %0d refused, tone table writes refused in use %0d, SELFTEST interrupts %0d",
      cov_tone_accepted, cov_tone_refused, cov_tone_table_in_use, cov_stt_irq);
    if (cov_same_cycle_write == 0 || cov_same_cycle_commit == 0 || cov_w1c_vs_event == 0 ||
        cov_tbl_in_use == 0 || cov_admit_stall == 0 || cov_aborted_stages == 0 ||
        cov_el_table_writes == 0 || cov_el_table_refused == 0 || cov_vel_accepted == 0 ||
        cov_vel_refused == 0 || cov_doppler_after_detect == 0 || cov_gen_admissions == 0 ||
        cov_selftest_stream_cycle == 0 || cov_selftest_gen_cycle == 0 ||
        cov_selftest_while_pending == 0 || cov_tone_accepted == 0 || cov_tone_refused == 0 ||
        cov_tone_table_in_use == 0 || cov_stt_irq == 0) begin
      fail("a required case was not reached");
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: tb_ctrl, %0d frames in the last run, %0d cycles", m_frames, cycle);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL: timeout");
    $fatal(1);
  end

endmodule
