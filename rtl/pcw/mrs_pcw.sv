// Point-cloud writer

module mrs_pcw
  import mrs_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
        mrs_cfg_if.unit   cfg,
        mrs_stage_if.unit angle_stage,
        mrs_hs_if.sink    meta,
        mrs_hs_if.sink    bf_res,
        mrs_hs_if.sink    dml1_res,
        mrs_hs_if.sink    dml2_res,
        mrs_hs_if.sink    dmle_res,
        mrs_wr_if.client  ring_wr,
        mrs_evt_if.pcw    evt,
        mrs_sig_if.pcw    sig
);

  // Entries carry data in their low bits, the rest is written as zero
  localparam int unsigned ENTRY_W = 225;
  localparam int unsigned FIFO_W = ENTRY_W + 1;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  // Record fields that the tone-cell check reads
  typedef struct packed {
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic                 read_error;
    logic                 format_error;
    logic [SNR_W-1:0]     beam_snr;
    logic [STEER_W-1:0]   az_index;
  } cell_record_t;

  typedef enum logic [1:0] {
    PCW_IDLE,
    PCW_RECORDS,
    PCW_DRAIN,
    PCW_SUMMARY
  } pcw_state_e;

  pcw_state_e                     state_q;
  logic          [   FRAME_W-1:0] frame_q;
  logic                           slot_q;
  logic                           aborted_q;
  logic          [     SEQ_W-1:0] seq_q;
  logic          [     SEQ_W-1:0] requests_q;
  logic          [          15:0] read_errors_q;
  logic          [     SEQ_W-1:0] el_pairs_q;
  logic          [     SEQ_W-1:0] vel_resolved_q;
  logic                           vel_no_map_q;
  logic          [          15:0] failed_q;
  logic                           capped_q;
  logic                           format_error_q;
  logic          [          15:0] total_q;
  logic          [          15:0] drops_q;
  logic                           frame_done_q;
  logic                           write_error_q;
  logic                           tone_dropped_q;

  mrs_meta_t                      meta_in;
  mrs_bf_res_t                    bf_in;
  mrs_dml1_res_t                  dml1_in;
  mrs_dml2_res_t                  dml2_in;
  mrs_dmle_res_t                  dmle_in;
  mrs_fstat_t                     fstat;
  logic                           frame_vel;
  logic          [  VEL_KS_W-1:0] vel_wraps;
  logic                           frame_generated;
  logic                           frame_tone;
  logic                           frame_aborted;

  logic                           results_valid;
  logic                           take_record;
  logic                           take_end;
  logic                           take_summary;
  logic                           two;
  mrs_record_t                    record;
  mrs_summary_t                   summary;

  logic                           fifo_in_valid;
  logic                           fifo_in_ready;
  logic          [    FIFO_W-1:0] fifo_in_data;
  logic                           fifo_out_valid;
  logic                           fifo_out_ready;
  logic          [    FIFO_W-1:0] fifo_out_data;
  logic          [FIFO_CNT_W-1:0] fifo_count;

  logic                           record_response;
  logic                           record_error;
  logic                           summary_response;
  logic                           response_error;
  logic                           ring_idle;
  logic                           ring_full;
  logic          [          31:0] ring_head;

  logic                                        record_issue;
  mrs_record_t                                 issued;
  logic                                        rec_clear;
  logic            [   SIG_W-1:0]              rec_sig      [1];
  logic            [ SIG_NUM-1:0][    SIG_W-1:0] sig_value;
  logic            [ SIG_NUM-1:0]              sig_match_q;
  logic                                        cell_valid_q;
  cell_record_t                                cell_record_q;
  logic            [   STEER_W:0]              az_above;
  logic            [ STEER_W-1:0]              az_below;
  logic                                        az_near;
  logic                                        cell_pass;
  logic                                        cell_hit_q;
  logic            [ SIG_NUM-1:0][SIG_OUT_W-1:0] sig_check;
  logic            [CELL_OUT_W-1:0]            cell_check;
  logic                                        check_failed;
  logic                                        stt_tone_q;
  logic                                        stt_valid_q;
  mrs_stt_status_t                             stt_status;
  mrs_stt_status_t                             stt_status_q;
  logic            [ SIG_NUM-1:0][    SIG_W-1:0] stt_sig_q;

  assign meta_in = mrs_meta_t'(meta.data);
  assign bf_in = mrs_bf_res_t'(bf_res.data);
  assign dml1_in = mrs_dml1_res_t'(dml1_res.data);
  assign dml2_in = mrs_dml2_res_t'(dml2_res.data);
  assign dmle_in = mrs_dmle_res_t'(dmle_res.data);
  assign fstat = cfg.fstat[slot_q];
  assign frame_vel = cfg.ctx[slot_q].vel;
  assign frame_generated = cfg.ctx[slot_q].generated;
  assign frame_tone = cfg.ctx[slot_q].tone_add || frame_generated;
  assign frame_aborted = aborted_q || fstat.aborted;

  // Unwrapped index d_s + 128 k. The bin keeps the low bits, and a negative
  // bin lowers the wrap count above them by one.
  assign vel_wraps = meta_in.vel.k - VEL_KS_W'(meta_in.det.doppler[DOPPLER_W-1]);

  // Join the results of one detection. DML2 answers only the requests, in order.
  assign results_valid = bf_res.valid && dml1_res.valid && dmle_res.valid &&
                         (!dml1_in.requested || dml2_res.valid);
  assign take_record   = (state_q == PCW_RECORDS) && meta.valid && !meta_in.is_end &&
                         results_valid && fifo_in_ready;
  assign take_end = (state_q == PCW_RECORDS) && meta.valid && meta_in.is_end;
  assign take_summary = (state_q == PCW_DRAIN) && (fifo_count == '0) && ring_idle;

  assign meta.ready = take_record || take_end;
  assign bf_res.ready = take_record;
  assign dml1_res.ready = take_record;
  assign dml2_res.ready = take_record && dml1_in.requested;
  assign dmle_res.ready = take_record;

  // Compose the record
  assign two = dml1_in.requested && dml2_in.two && !meta_in.read_error;

  always_comb begin
    record                         = '0;
    record.frame                   = frame_q;
    record.seq                     = seq_q;
    record.kind                    = KIND_RECORD;
    record.range                   = meta_in.det.range;
    record.doppler                 = meta_in.det.doppler;
    record.count                   = two ? 2'd2 : 2'd1;
    record.flags[RF_EDGE]          = dml1_in.edge_hit && !two && !meta_in.read_error;
    record.flags[RF_READ_ERROR]    = meta_in.read_error;
    record.flags[RF_REQUESTED]     = dml1_in.requested;
    record.flags[RF_CAPPED]        = dml1_in.capped;
    record.flags[RF_OVERFLOW]      = fstat.range_overflow || fstat.doppler_overflow;
    record.flags[RF_TILE_ERROR]    = fstat.tile_read_error;
    record.flags[RF_FORMAT_ERROR]  = meta_in.format_error;
    record.cfar_snr                = meta_in.det.snr;
    record.noise                   = meta_in.det.noise;
    record.generated               = frame_generated;

    // Demultiplexer result
    record.flags[RF_WEAK_ROTATION] = meta_in.ddm.weak_rotation;
    record.doppler_full            = meta_in.ddm.doppler_full;
    record.rotation                = meta_in.ddm.rotation;
    record.ddm_exp                 = meta_in.ddm.exp;

    // Velocity disambiguation result, kept for a failed snapshot
    if (frame_vel) begin
      record.doppler_full = {vel_wraps, meta_in.det.doppler};
      record.vel_resolved = meta_in.vel.resolved;
      record.vel_weak     = meta_in.vel.weak_rival;
    end

    // Angles of a snapshot that was read
    if (!meta_in.read_error) begin
      record.el_beam     = bf_in.el_beam;
      record.el_frac     = bf_in.el_frac;
      record.beam_snr    = bf_in.beam_snr;
      record.el_count    = dmle_in.count;
      record.el_edge     = dmle_in.edge_hit;
      record.el_index    = dmle_in.index;
      record.el_dml_frac = dmle_in.frac;
      record.el_index2   = dmle_in.index2;
      if (two) begin
        record.az_index  = dml2_in.index_a;
        record.az_index2 = dml2_in.index_b;
      end else begin
        record.az_index = dml1_in.index;
        if (!dml1_in.edge_hit) begin
          record.az_frac = dml1_in.frac;
        end
      end
    end
  end

  // Compose the summary once every record of the frame has answered
  always_comb begin
    summary                            = '0;
    summary.frame                      = frame_q;
    summary.seq                        = seq_q;
    summary.kind                       = KIND_SUMMARY;
    summary.records                    = seq_q;
    summary.total                      = total_q;
    summary.drops                      = drops_q;
    summary.failed_writes              = failed_q;
    summary.requests                   = requests_q;
    summary.flags[SF_ABORTED]          = frame_aborted;
    summary.flags[SF_TILE_ERROR]       = fstat.tile_read_error;
    summary.flags[SF_CUBE_WRITE_ERROR] = fstat.cube_write_error;
    summary.flags[SF_RANGE_OVERFLOW]   = fstat.range_overflow;
    summary.flags[SF_DOPPLER_OVERFLOW] = fstat.doppler_overflow;
    summary.flags[SF_LIST_OVERFLOW]    = (drops_q != '0);
    summary.flags[SF_CAPPED]           = capped_q;
    summary.flags[SF_READ_ERROR]       = (read_errors_q != '0);
    summary.format_error               = fstat.format_error || format_error_q;
    summary.ddm                        = cfg.ctx[slot_q].ddm;
    summary.dmle                       = cfg.ctx[slot_q].dmle;
    summary.vel                        = frame_vel;
    summary.vel_no_map                 = frame_vel && vel_no_map_q;
    summary.range_overflow_count       = fstat.range_overflow_count;
    summary.doppler_overflow_count     = fstat.doppler_overflow_count;
    summary.read_errors                = read_errors_q;
    summary.el_pairs                   = el_pairs_q;
    summary.vel_resolved               = vel_resolved_q;
    summary.tone                       = frame_tone;
    summary.generated                  = frame_generated;
    summary.selftest_failed            = check_failed;
    summary.sig_check                  = sig_check;
    summary.cell_check                 = cell_check;
  end

  // Frame control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PCW_IDLE;
    end else begin
      case (state_q)
        PCW_IDLE: begin
          if (angle_stage.start) begin
            state_q <= PCW_RECORDS;
          end
        end
        PCW_RECORDS: begin
          if (take_end) begin
            state_q <= PCW_DRAIN;
          end
        end
        PCW_DRAIN: begin
          if (take_summary) begin
            state_q <= PCW_SUMMARY;
          end
        end
        PCW_SUMMARY: begin
          if (summary_response) begin
            state_q <= PCW_IDLE;
          end
        end
        default: state_q <= PCW_IDLE;
      endcase
    end
  end

  // Frame tallies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q        <= '0;
      slot_q         <= 1'b0;
      aborted_q      <= 1'b0;
      seq_q          <= '0;
      requests_q     <= '0;
      read_errors_q  <= '0;
      el_pairs_q     <= '0;
      vel_resolved_q <= '0;
      vel_no_map_q   <= 1'b0;
      failed_q       <= '0;
      capped_q       <= 1'b0;
      format_error_q <= 1'b0;
      total_q        <= '0;
      drops_q        <= '0;
      tone_dropped_q <= 1'b0;
    end else begin
      if ((state_q == PCW_IDLE) && angle_stage.start) begin
        frame_q        <= angle_stage.frame;
        slot_q         <= angle_stage.slot;
        aborted_q      <= angle_stage.aborted;
        seq_q          <= '0;
        requests_q     <= '0;
        read_errors_q  <= '0;
        el_pairs_q     <= '0;
        vel_resolved_q <= '0;
        vel_no_map_q   <= 1'b0;
        failed_q       <= '0;
        capped_q       <= 1'b0;
        format_error_q <= 1'b0;
        total_q        <= '0;
        drops_q        <= '0;
        tone_dropped_q <= 1'b0;
      end else begin
        if (take_record) begin
          seq_q          <= seq_q + 1'b1;
          requests_q     <= requests_q + SEQ_W'(dml1_in.requested);
          read_errors_q  <= read_errors_q + 16'(meta_in.read_error);
          el_pairs_q     <= el_pairs_q + SEQ_W'(record.el_count == 2'd2);
          vel_resolved_q <= vel_resolved_q + SEQ_W'(record.vel_resolved);
          capped_q       <= capped_q || dml1_in.capped;
          format_error_q <= format_error_q || meta_in.format_error;
        end
        if (take_end) begin
          total_q        <= meta_in.total;
          drops_q        <= meta_in.drops;
          vel_no_map_q   <= meta_in.vel_no_map;
          tone_dropped_q <= meta_in.tone_dropped;
        end
        if (record_error) begin
          failed_q <= failed_q + 1'b1;
        end
      end
    end
  end

  // Entry queue
  assign fifo_in_valid = take_record || take_summary;
  assign fifo_in_data  = take_summary ? {1'b1, ENTRY_W'(summary)} : {1'b0, ENTRY_W'(record)};

  mrs_fifo #(
    .WIDTH(FIFO_W),
    .DEPTH(FIFO_DEPTH)
  ) u_entries (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fifo_in_valid),
    .in_ready (fifo_in_ready),
    .in_data  (fifo_in_data),
    .out_valid(fifo_out_valid),
    .out_ready(fifo_out_ready),
    .out_data (fifo_out_data),
    .count    (fifo_count)
  );

  // Ring writes
  mrs_pcw_ring #(
    .ENTRY_W(ENTRY_W)
  ) u_ring (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry_valid     (fifo_out_valid),
    .entry_ready     (fifo_out_ready),
    .entry           (fifo_out_data[ENTRY_W-1:0]),
    .entry_summary   (fifo_out_data[ENTRY_W]),
    .ring_size_log   (cfg.ring_size_log),
    .ring_tail       (cfg.ring_tail),
    .ring_wr         (ring_wr),
    .record_response (record_response),
    .record_error    (record_error),
    .summary_response(summary_response),
    .response_error  (response_error),
    .idle            (ring_idle),
    .ring_full       (ring_full),
    .head            (ring_head)
  );

  // Records signature over the entries as they are issued, frame and seq
  // taken as zero
  assign record_issue = fifo_out_valid && fifo_out_ready && !fifo_out_data[ENTRY_W];
  assign issued       = mrs_record_t'(AXI_DATA_W'(fifo_out_data[ENTRY_W-1:0]));
  assign rec_clear    = (state_q == PCW_IDLE) && angle_stage.start;

  mrs_crc32 #(
    .DATA_W  (AXI_DATA_W),
    .CHANNELS(1)
  ) u_rec_crc (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (rec_clear),
    .enable (record_issue),
    .channel(1'b0),
    .data   ({issued[$bits(issued)-1:SEQ_W+FRAME_W], (SEQ_W + FRAME_W)'(0)}),
    .crc    (rec_sig)
  );

  // Compare the signatures with their expected values. The compare is
  // registered, which is safe because the summary waits for the last record's
  // response, at least three cycles after the record went into the signature.
  assign sig_value[SIG_RC]  = sig.rc_sig[slot_q];
  assign sig_value[SIG_DC]  = sig.dc_sig[slot_q];
  assign sig_value[SIG_REC] = rec_sig[0];

  always_ff @(posedge clk) begin
    for (int i = 0; i < SIG_NUM; i++) begin
      sig_match_q[i] <= (sig_value[i] == cfg.ctx[slot_q].sig_expected[i]);
    end
  end

  // Register the issued record, then judge it against the tone cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_q <= 1'b0;
    end else begin
      cell_valid_q <= record_issue;
    end
  end

  always_ff @(posedge clk) begin
    cell_record_q.range        <= issued.range;
    cell_record_q.doppler      <= issued.doppler;
    cell_record_q.read_error   <= issued.flags[RF_READ_ERROR];
    cell_record_q.format_error <= issued.flags[RF_FORMAT_ERROR];
    cell_record_q.beam_snr     <= issued.beam_snr;
    cell_record_q.az_index     <= issued.az_index;
  end

  // The distance of az_index from the expected index is taken from whichever
  // difference does not borrow
  assign az_above  = {1'b0, cell_record_q.az_index} - {1'b0, cfg.ctx[slot_q].check_az};
  assign az_below  = cfg.ctx[slot_q].check_az - cell_record_q.az_index;
  assign az_near   = az_above[STEER_W] ? (az_below <= cfg.ctx[slot_q].check_az_tol)
                                       : (az_above[STEER_W-1:0] <= cfg.ctx[slot_q].check_az_tol);
  assign cell_pass = (cell_record_q.range == cfg.ctx[slot_q].check_range) &&
                     (cell_record_q.doppler == cfg.ctx[slot_q].check_doppler) &&
                     !cell_record_q.read_error && !cell_record_q.format_error &&
                     (cell_record_q.beam_snr >= cfg.ctx[slot_q].check_snr) && az_near;

  always_ff @(posedge clk) begin
    if (!rst_n || rec_clear) begin
      cell_hit_q <= 1'b0;
    end else if (cell_valid_q && cell_pass) begin
      cell_hit_q <= 1'b1;
    end
  end

  // Outcomes of the checks
  always_comb begin
    for (int i = 0; i < SIG_NUM; i++) begin
      if (!frame_tone || !cfg.ctx[slot_q].sig_enable[i]) begin
        sig_check[i] = SIG_OFF;
      end else if (frame_aborted) begin
        sig_check[i] = SIG_ABORTED;
      end else if (sig_match_q[i]) begin
        sig_check[i] = SIG_PASSED;
      end else begin
        sig_check[i] = SIG_FAILED;
      end
    end

    if (!frame_tone || !cfg.ctx[slot_q].check_cell) begin
      cell_check = CELL_OFF;
    end else if (frame_aborted) begin
      cell_check = CELL_ABORTED;
    end else if (cell_hit_q) begin
      cell_check = CELL_PASSED;
    end else if (tone_dropped_q) begin
      cell_check = CELL_DROPPED;
    end else begin
      cell_check = CELL_FAILED;
    end

    check_failed = (cell_check == CELL_FAILED);
    for (int i = 0; i < SIG_NUM; i++) begin
      check_failed |= (sig_check[i] == SIG_FAILED);
    end
  end

  // Hold the self-test result of the frame for its summary's response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stt_tone_q <= 1'b0;
    end else if (take_summary) begin
      stt_tone_q <= frame_tone;
    end
  end

  always_comb begin
    stt_status            = '0;
    stt_status.frame      = frame_q;
    stt_status.sig_check  = sig_check;
    stt_status.cell_check = cell_check;
    stt_status.generated  = frame_generated;
    stt_status.failed     = check_failed;
  end

  always_ff @(posedge clk) begin
    if (take_summary) begin
      stt_status_q <= stt_status;
      stt_sig_q    <= sig_value;
    end
  end

  // Interrupt coalescing
  mrs_pcw_coal u_coal (
    .clk             (clk),
    .rst_n           (rst_n),
    .coal_count      (cfg.coal_count),
    .coal_timeout    (cfg.coal_timeout),
    .record_response (record_response),
    .summary_response(summary_response),
    .records_irq     (evt.records_irq)
  );

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_done_q  <= 1'b0;
      write_error_q <= 1'b0;
      stt_valid_q   <= 1'b0;
    end else begin
      frame_done_q  <= summary_response;
      write_error_q <= response_error;
      stt_valid_q   <= summary_response && stt_tone_q;
    end
  end

  // Coarse azimuth beam and reserved entry bits are not written
  logic unused_bits;
  assign unused_bits = ^{bf_in.az_beam, issued[SEQ_W+FRAME_W-1:0], record[$bits(
    record
  )-1:ENTRY_W], summary[$bits(
    summary
  )-1:ENTRY_W]};

  assign evt.ring_write_error = write_error_q;
  assign evt.ring_full = ring_full;
  assign evt.frame_done = frame_done_q;
  assign evt.ring_head = ring_head;
  assign angle_stage.done = frame_done_q;
  assign evt.stt_valid = stt_valid_q;
  assign evt.stt_status = stt_status_q;
  assign evt.stt_sig = stt_sig_q;

endmodule
