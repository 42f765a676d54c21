// Frame status, counters and interrupt status

module mrs_ctrl_stat
  import mrs_pkg::*;
  import mrs_ctrl_pkg::*;
(
  input logic           clk,
  input logic           rst_n,
        mrs_evt_if.ctrl evt,

  // Frame admission and end of acquisition
  input logic admit,
  input logic admit_slot,
  input logic acq_done,
  input logic acq_done_slot,
  input logic acq_done_aborted,

  // Register writes
  input logic [IRQ_W-1:0] irq_clear,
  input logic [ERR_W-1:0] err_clear,
  input logic [ N_RX-1:0] clip_clear,

  // Interrupt enable after this cycle
  input logic [IRQ_W-1:0] irq_enable_next,

  output mrs_fstat_t                          fstat     [2],
  output logic       [CNT_NUM-1:0][CNT_W-1:0] counters,
  output logic       [  IRQ_W-1:0]            irq_status,
  output logic       [  ERR_W-1:0]            err_status,
  output logic       [   N_RX-1:0]            clip_flags,
  output mrs_stt_status_t                     stt_status,
  output logic       [SIG_NUM-1:0][SIG_W-1:0] stt_sig,
  output logic                                irq
);

  localparam logic [15:0] SAT_MAX = 16'hFFFF;

  mrs_fstat_t                          fstat_q        [2];
  logic       [CNT_NUM-1:0][CNT_W-1:0] counter_values;
  logic       [CNT_RUN-1:0]            count;
  logic       [  IRQ_W-1:0]            irq_q;
  logic       [  IRQ_W-1:0]            irq_next;
  logic       [  IRQ_W-1:0]            irq_set;
  logic                                irq_line_q;
  logic       [  ERR_W-1:0]            err_q;
  logic       [  ERR_W-1:0]            err_set;
  logic       [   N_RX-1:0]            clip_q;
  mrs_stt_status_t                     stt_status_q;
  logic       [SIG_NUM-1:0][SIG_W-1:0] stt_sig_q;

  // Frame status per slot, cleared at admission, events win over the clear
  for (genvar s = 0; s < 2; s++) begin : g_fstat
    logic range_event;
    logic doppler_event;
    logic tile_event;
    logic format_event;
    logic cube_event;
    logic abort_event;

    assign range_event = evt.range_overflow && (evt.range_overflow_slot == 1'(s));
    assign doppler_event = evt.doppler_overflow && (evt.doppler_overflow_slot == 1'(s));
    assign tile_event = evt.tile_read_error && (evt.tile_read_error_slot == 1'(s));
    assign format_event = evt.tile_format_error && (evt.tile_format_error_slot == 1'(s));
    assign cube_event    = (evt.rc_write_error && (evt.rc_write_error_slot == 1'(s))) ||
                           (evt.dc_write_error && (evt.dc_write_error_slot == 1'(s)));
    assign abort_event   = (evt.line_abort && (evt.line_abort_slot == 1'(s))) ||
                           (acq_done && acq_done_aborted && (acq_done_slot == 1'(s)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fstat_q[s] <= '0;
      end else begin
        if (admit && (admit_slot == 1'(s))) begin
          fstat_q[s] <= '0;
        end
        if (abort_event) begin
          fstat_q[s].aborted <= 1'b1;
        end
        if (tile_event) begin
          fstat_q[s].tile_read_error <= 1'b1;
        end
        if (format_event) begin
          fstat_q[s].format_error <= 1'b1;
        end
        if (cube_event) begin
          fstat_q[s].cube_write_error <= 1'b1;
        end
        if (range_event) begin
          fstat_q[s].range_overflow <= 1'b1;
          if (admit && (admit_slot == 1'(s))) begin
            fstat_q[s].range_overflow_count <= 16'd1;
          end else if (fstat_q[s].range_overflow_count != SAT_MAX) begin
            fstat_q[s].range_overflow_count <= fstat_q[s].range_overflow_count + 1'b1;
          end
        end
        if (doppler_event) begin
          fstat_q[s].doppler_overflow <= 1'b1;
          if (admit && (admit_slot == 1'(s))) begin
            fstat_q[s].doppler_overflow_count <= 16'd1;
          end else if (fstat_q[s].doppler_overflow_count != SAT_MAX) begin
            fstat_q[s].doppler_overflow_count <= fstat_q[s].doppler_overflow_count + 1'b1;
          end
        end
      end
    end
  end

  // Counter events
  always_comb begin
    count                   = '0;
    count[CNT_FRAMES]       = admit;
    count[CNT_ABORTS]       = evt.line_abort;
    count[CNT_STALL]        = evt.stall;
    count[CNT_DISCARD]      = evt.discard;
    count[CNT_INTERFERENCE] = evt.interference;
    count[CNT_LINES]        = evt.line_done;
    count[CNT_RANGE_SAT]    = evt.range_overflow;
    count[CNT_DOPPLER_SAT]  = evt.doppler_overflow;
    count[CNT_RING_ERRORS]  = evt.ring_write_error;
    count[CNT_SNAP_ERRORS]  = evt.snap_read_error;
    count[CNT_FRAMES_DONE]  = evt.frame_done;
  end

  for (genvar c = 0; c < CNT_RUN; c++) begin : g_counter
    mrs_ctrl_counter #(
      .WIDTH(CNT_W)
    ) u_counter (
      .clk   (clk),
      .rst_n (rst_n),
      .first (count[c]),
      .second(1'b0),
      .value (counter_values[c])
    );
  end

  // Count both format errors of a cycle, a tile and a snapshot can fail together
  mrs_ctrl_counter #(
    .WIDTH(CNT_W)
  ) u_format_counter (
    .clk   (clk),
    .rst_n (rst_n),
    .first (evt.tile_format_error),
    .second(evt.snap_format_error),
    .value (counter_values[CNT_FORMAT_ERRORS])
  );

  // Error status events
  always_comb begin
    err_set                       = '0;
    err_set[ERR_LINE]             = evt.line_abort;
    err_set[ERR_TILE_READ]        = evt.tile_read_error;
    err_set[ERR_CUBE_WRITE]       = evt.rc_write_error || evt.dc_write_error;
    err_set[ERR_RING_WRITE]       = evt.ring_write_error;
    err_set[ERR_SNAP_READ]        = evt.snap_read_error;
    err_set[ERR_OWNER]            = evt.owner_refused;
    err_set[ERR_RANGE_OVERFLOW]   = evt.range_overflow;
    err_set[ERR_DOPPLER_OVERFLOW] = evt.doppler_overflow;
    err_set[ERR_LIST_OVERFLOW]    = evt.list_overflow;
    err_set[ERR_FORMAT]           = evt.tile_format_error || evt.snap_format_error;
  end

  // Interrupt status events, with ERROR for an error bit that goes from 0 to 1
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_RECORDS]    = evt.records_irq;
    irq_set[IRQ_FRAME_DONE] = evt.frame_done;
    irq_set[IRQ_ABORT]      = evt.line_abort;
    irq_set[IRQ_ERROR]      = |(err_set & ~err_q);
    irq_set[IRQ_RING_FULL]  = evt.ring_full;
    irq_set[IRQ_SELFTEST]   = evt.stt_valid && evt.stt_status.failed;
  end

  // Sticky bits, an event wins over a clear in the same cycle
  assign irq_next = (irq_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q  <= '0;
      irq_q  <= '0;
      clip_q <= '0;
    end else begin
      err_q  <= (err_q & ~err_clear) | err_set;
      irq_q  <= irq_next;
      clip_q <= (clip_q & ~clip_clear) | evt.clip;
    end
  end

  // Self-test result of the last frame with the tone on, reserved bits kept at zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stt_status_q <= '0;
      stt_sig_q    <= '0;
    end else if (evt.stt_valid) begin
      stt_status_q              <= evt.stt_status;
      stt_status_q.reserved_hi  <= '0;
      stt_status_q.reserved_sig <= '0;
      stt_sig_q                 <= evt.stt_sig;
    end
  end

  // Register the interrupt line from the next status and enable, so that it
  // changes in the same cycle as the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_line_q <= 1'b0;
    end else begin
      irq_line_q <= |(irq_next & irq_enable_next);
    end
  end

  assign fstat      = fstat_q;
  assign counters   = counter_values;
  assign irq_status = irq_q;
  assign err_status = err_q;
  assign clip_flags = clip_q;
  assign stt_status = stt_status_q;
  assign stt_sig    = stt_sig_q;
  assign irq        = irq_line_q;

  // The head count is read by the register file directly
  logic unused_evt;
  assign unused_evt = ^evt.ring_head;

endmodule
