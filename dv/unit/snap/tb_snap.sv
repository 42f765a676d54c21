// Snapshot fetch unit testbench

module tb_snap;
  import mrs_pkg::*;

  localparam int unsigned ELEMS = N_AZ + N_EL;
  localparam int unsigned MAX_ELEMS = 1 << 17;
  localparam int unsigned LATENCY_MIN = 80;
  localparam int unsigned LATENCY_MAX = 120;
  localparam int unsigned BEAT_GAP_PCT = 10;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam int unsigned PERIOD_LIMIT = 256;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned ELEM_BITS = $bits(mrs_elem_t);
  localparam int unsigned SECOND_BURST_MAX = 40;

  class det_c;
    int unsigned        range;
    int unsigned        doppler;
    int unsigned        snr;
    int unsigned        noise;
    int                 err_first;
    int                 err_last;
    int unsigned        split;
    bit                 read_error;
    bit                 format_error;
    int unsigned        rotation;
    int                 exponent;
    bit                 weak_rotation;
    int                 doppler_full;
    bit                 vel_resolved;
    bit                 vel_weak;
    int                 vel_k;
    logic        [31:0] snapshot      [N_CH];
  endclass

  class write_c;
    int unsigned table_id;
    int unsigned table_set;
    int unsigned index;
    logic [31:0] data;
  endclass

  class frame_c;
    int unsigned slot;
    int unsigned table_set;
    bit          aborted;
    int unsigned count;
    int unsigned total;
    int unsigned drops;
    int unsigned bf_ready;
    int unsigned dml_ready;
    int unsigned meta_ready;
    int unsigned req_ready;
    int unsigned det_gap;
    bit          unstalled;
    int unsigned reset_at;
    bit          bfp;
    int unsigned n_tx;
    int unsigned next_gap;
    bit          other_bfp;
    int unsigned other_n_tx;
    int unsigned other_at;
    bit          ddm;
    int unsigned n_ddm;
    int unsigned ddm_weak;
    bit          restart;
    bit          other_ddm;
    int unsigned other_n_ddm;
    int unsigned el_ready;
    bit          dmle;
    bit          vel;
    bit          no_map;
    bit          other_vel;
    bit          generated;
    bit          tone_dropped;
    write_c      writes      [$];
    det_c        dets        [$];

    // MIMO mode and its settings
    function automatic string mode();
      return {
        ddm ? $sformatf("DDM M %0d N_ddm %0d weak %0d", n_tx, n_ddm, ddm_weak) : "TDM",
        vel ? " with velocity rotation" : ""
      };
    endfunction

    // Every consumer takes an element in every cycle
    function automatic bit free_running();
      return unstalled && bf_ready == 100 && dml_ready == 100 && el_ready == 100
          && meta_ready == 100;
    endfunction

    // Beats of one snapshot read: whole groups of four blocks in BFP
    function automatic int unsigned beats();
      return bfp ? BFP_GROUP_SLOTS * ((n_tx + BFP_GROUP_SLOTS - 1) / BFP_GROUP_SLOTS) : SNAP_BEATS;
    endfunction
  endclass

  class read_c;
    det_c        det;
    int unsigned tag;
    int unsigned due;
  endclass

  logic clk;
  logic rst_n;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if angle_stage ();
  mrs_rd_if snap_rd ();
  mrs_evt_if evt ();
  mrs_hs_if #(
    .W($bits(mrs_det_msg_t))
  ) det (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W(ELEM_BITS)
  ) bf_elem (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W(ELEM_BITS)
  ) dml_elem (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W(ELEM_BITS)
  ) el_elem (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_meta_t))
  ) meta (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_snap dut (
    .clk        (clk),
    .rst_n      (rst_n),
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

  frame_c                      frames       [        $];
  logic        [ELEM_BITS-1:0] expected     [MAX_ELEMS];
  int unsigned                 cycle;
  int unsigned                 errors;
  int unsigned                 frame_index;
  bit                          frame_active;
  bit                          frame_ended;
  int unsigned                 elems_before;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop at the error limit, because a broken stream can repeat one error for ever
  function automatic void fail(string message);
    errors++;
    $display("tb_snap: ERROR cycle %0d frame %0d: %s", cycle, frame_index, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "tb_snap: FAIL, stopped at %0d errors", errors);
    end
  endfunction

  // Read the frames, tables and snapshots
  task automatic load(string dir);
    int     fd;
    string  kind;
    write_c pending[$];
    frame_c frame;
    det_c   entry;
    int     code;
    fd = $fopen({dir, "/script.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_snap: cannot open %s/script.txt", dir);
    end
    while ($fscanf(
      fd, "%s", kind
    ) == 1) begin
      if (kind == "T") begin
        write_c w = new();
        code = $fscanf(fd, "%d %d %d %h", w.table_id, w.table_set, w.index, w.data);
        pending.push_back(w);
      end else if (kind == "F") begin
        frame = new();
        code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          frame.slot,
          frame.table_set,
          frame.aborted,
          frame.count,
          frame.total,
          frame.drops,
          frame.bf_ready,
          frame.dml_ready,
          frame.meta_ready,
          frame.req_ready,
          frame.det_gap,
          frame.unstalled,
          frame.reset_at,
          frame.bfp,
          frame.n_tx,
          frame.next_gap,
          frame.other_bfp,
          frame.other_n_tx,
          frame.other_at,
          frame.ddm,
          frame.n_ddm,
          frame.ddm_weak,
          frame.restart,
          frame.other_ddm,
          frame.other_n_ddm,
          frame.el_ready,
          frame.dmle,
          frame.vel,
          frame.no_map,
          frame.other_vel,
          frame.generated,
          frame.tone_dropped
        );
        if (code != 32) begin
          $fatal(1, "tb_snap: frame %0d has %0d fields, want 32", frames.size(), code);
        end
        frame.writes = pending;
        pending.delete();
        frames.push_back(frame);
      end else if (kind == "D") begin
        entry = new();
        code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          entry.range,
          entry.doppler,
          entry.snr,
          entry.noise,
          entry.err_first,
          entry.err_last,
          entry.split,
          entry.read_error,
          entry.format_error,
          entry.rotation,
          entry.exponent,
          entry.weak_rotation,
          entry.doppler_full,
          entry.vel_resolved,
          entry.vel_weak,
          entry.vel_k
        );
        frame.dets.push_back(entry);
      end else if (kind == "S") begin
        for (int v = 0; v < N_CH; v++) begin
          code = $fscanf(fd, "%h", entry.snapshot[v]);
        end
      end else begin
        $fatal(1, "tb_snap: bad script record %s", kind);
      end
    end
    $fclose(fd);
  endtask

  // Frame sequence
  initial begin
    string dir;
    int    elems_total;
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_snap: +dir=<vector directory> is required");
    end
    load(dir);
    elems_total = 0;
    foreach (frames[f]) begin
      elems_total += frames[f].dets.size() * ELEMS;
    end
    $readmemh({dir, "/elems.hex"}, expected, 0, elems_total - 1);
    $display("tb_snap: %0d frames, %0d detections", frames.size(), elems_total / ELEMS);

    rst_n               = 1'b0;
    tbl.wr              = 1'b0;
    tbl.id              = '0;
    tbl.set             = 1'b0;
    tbl.index           = '0;
    tbl.data            = '0;
    angle_stage.start   = 1'b0;
    angle_stage.frame   = '0;
    angle_stage.slot    = 1'b0;
    angle_stage.aborted = 1'b0;
    angle_stage.done    = 1'b0;
    cfg.ctx[0]          = '0;
    cfg.ctx[1]          = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    foreach (frames[f]) begin
      automatic frame_c frame = frames[f];

      // A frame that follows a reset was started by it
      if (!frame.restart) begin
        // Load the tables named before this frame
        foreach (frame.writes[i]) begin
          tbl.wr    <= 1'b1;
          tbl.id    <= TBL_ID_W'(frame.writes[i].table_id);
          tbl.set   <= frame.writes[i].table_set[0];
          tbl.index <= TBL_INDEX_W'(frame.writes[i].index);
          tbl.data  <= frame.writes[i].data;
          @(posedge clk);
        end
        tbl.wr <= 1'b0;

        // Start the angle stage of the frame
        set_context(frame);
        @(posedge clk);
        begin_frame(f);
        @(posedge clk);
        angle_stage.start <= 1'b0;
        frame_active = 1'b1;
      end
      $display(
        "tb_snap: frame %0d starts, slot %0d, table set %0d, %s %s, %0d beats, %0d detections, aborted %0b, elevation DML %0b, el_elem ready %0d%%, generated %0b, tone dropped %0b",
        f, frame.slot, frame.table_set, frame.mode(), frame.bfp ? "BFP" : "16-bit", frame.beats(),
        frame.dets.size(), frame.aborted, frame.dmle, frame.el_ready, frame.generated,
        frame.tone_dropped);
      if (frame.reset_at != 0) begin
        repeat (frame.reset_at) @(posedge clk);
        if (frame_ended) begin
          fail("frame ended before its reset");
        end
        reset_in_traffic(f);
      end else begin
        // The next frame may take the other slot's context while this one runs
        for (int unsigned n = 1; !frame_ended; n++) begin
          @(posedge clk);
          if (n == frame.other_at) begin
            cfg.ctx[!frame.slot[0]].cube_bfp <= frame.other_bfp;
            cfg.ctx[!frame.slot[0]].n_tx     <= 4'(frame.other_n_tx);
            cfg.ctx[!frame.slot[0]].ddm      <= frame.other_ddm;
            cfg.ctx[!frame.slot[0]].n_ddm    <= 4'(frame.other_n_ddm);
            cfg.ctx[!frame.slot[0]].vel      <= frame.other_vel;
          end
        end
      end
      if (!(frame.reset_at != 0 && f + 1 < frames.size() && frames[f+1].restart)) begin
        frame_active = 1'b0;
        repeat (frame.next_gap) @(posedge clk);
      end
    end
    finish();
  end

  // Frame context in the slot of the frame
  task automatic set_context(frame_c frame);
    cfg.ctx[frame.slot].table_set <= frame.table_set[0];
    cfg.ctx[frame.slot].cube_bfp  <= frame.bfp;
    cfg.ctx[frame.slot].n_tx      <= 4'(frame.n_tx);
    cfg.ctx[frame.slot].ddm       <= frame.ddm;
    cfg.ctx[frame.slot].n_ddm     <= 4'(frame.n_ddm);
    cfg.ctx[frame.slot].ddm_weak  <= DDM_WEAK_W'(frame.ddm_weak);
    cfg.ctx[frame.slot].dmle      <= frame.dmle;
    cfg.ctx[frame.slot].vel       <= frame.vel;
    cfg.ctx[frame.slot].generated <= frame.generated;
    cfg.ctx[frame.slot].tone_add  <= 1'b0;
  endtask

  // Angle stage start, in the cycle after the next edge
  task automatic begin_frame(int unsigned f);
    frame_index = f;
    frame_ended = 1'b0;
    req_count   = 0;
    angle_stage.start   <= 1'b1;
    angle_stage.frame   <= FRAME_W'(f);
    angle_stage.slot    <= frames[f].slot[0];
    angle_stage.aborted <= frames[f].aborted;
  endtask

  // Reset in mid-frame, then drop the rest of the frame. A frame marked to
  // restart gets its first list entry on the link during the reset, and its
  // angle stage starts in the first cycle after it.
  task automatic reset_in_traffic(int unsigned f);
    automatic frame_c frame = frames[f];
    automatic bit restart = (f + 1 < frames.size()) && frames[f+1].restart;
    rst_n <= 1'b0;
    @(posedge clk);
    $display("tb_snap: reset at cycle %0d with %0d reads outstanding, %0d of %0d elements taken",
             cycle, outstanding, bf_count - elems_before, frame.dets.size() * ELEMS);
    reads.delete();
    landed_cycle.delete();
    outstanding         = 0;
    outstanding_max     = 0;
    reserved_max        = 0;
    elems_before        = elems_before + frame.dets.size() * ELEMS;
    bf_count            = elems_before;
    dml_count           = elems_before;
    el_count            = elems_before;
    meta_count          = 0;
    read_error_events   = read_errors_sent;
    format_error_events = format_errors_sent;
    meta_cycle.delete();
    if (restart) begin
      set_context(frames[f+1]);
      frame_index = f + 1;
      req_count   = 0;
      preload     = 1'b1;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (restart) begin
      begin_frame(f + 1);
      @(posedge clk);
      angle_stage.start <= 1'b0;
      preload = 1'b0;
      $display("tb_snap: frame %0d starts in the first cycle after the reset, list entry waiting",
               f + 1);
    end else begin
      frame_ended = 1'b1;
    end
  endtask

  // List stream: entries in order, then the end marker
  int unsigned  det_sent;
  logic         det_valid;
  mrs_det_msg_t det_data;

  assign det.valid = det_valid;
  assign det.data  = det_data;

  bit preload;

  always @(posedge clk) begin
    automatic int unsigned next = det_sent;
    automatic frame_c frame = frames[frame_index];
    if (!rst_n && det.ready) begin
      fail("list ready in reset");
    end
    if (!frame_active) begin
      det_valid <= 1'b0;
      det_sent  <= 0;
    end else if (!rst_n) begin
      // Offer the first entry of a frame that starts right after the reset
      det_valid <= preload;
      det_sent  <= 0;
      if (frame.dets.size() == 0) begin
        det_data <= end_message(frame);
      end else begin
        det_data <= entry_message(frame.dets[0]);
      end
    end else begin
      if (det_valid && det.ready) begin
        next++;
      end
      if (det_valid && !det.ready) begin
        det_valid <= 1'b1;
      end else if (next <= frame.dets.size() && $urandom_range(99) >= frame.det_gap) begin
        det_valid <= 1'b1;
        if (next == frame.dets.size()) begin
          det_data <= end_message(frame);
        end else begin
          det_data <= entry_message(frame.dets[next]);
        end
      end else begin
        det_valid <= 1'b0;
      end
      det_sent <= next;
    end
  end

  // List entry with its wrap result, and the end marker
  function automatic mrs_det_msg_t entry_message(det_c entry);
    mrs_det_msg_t message;
    message                 = '0;
    message.det.range       = RANGE_W'(entry.range);
    message.det.doppler     = DOPPLER_W'(entry.doppler);
    message.det.snr         = SNR_W'(entry.snr);
    message.det.noise       = NCI_W'(entry.noise);
    message.vel.resolved    = entry.vel_resolved;
    message.vel.weak_rival  = entry.vel_weak;
    message.vel.k           = VEL_KS_W'(entry.vel_k);
    return message;
  endfunction

  function automatic mrs_det_msg_t end_message(frame_c frame);
    mrs_det_msg_t message;
    message            = '0;
    message.is_end     = 1'b1;
    message.vel_no_map   = frame.no_map;
    message.tone_dropped = frame.tone_dropped;
    message.total      = DET_CNT_W'(frame.total);
    message.drops      = DET_CNT_W'(frame.drops);
    return message;
  endfunction

  // Memory: requests in order, data after 80 to 120 cycles, never stalled
  read_c       reads              [$];
  int unsigned landed_cycle       [$];
  int unsigned req_count;
  int unsigned beat;
  int unsigned outstanding;
  int unsigned outstanding_max;
  int unsigned reserved_max;
  int unsigned read_errors_sent;
  int unsigned format_errors_sent;
  logic        req_ready;

  assign snap_rd.req_ready = req_ready;

  always @(posedge clk) begin
    automatic frame_c frame = frames[frame_index];
    if (!rst_n) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= $urandom_range(99) < frame.req_ready;
      if (snap_rd.req_valid && snap_rd.req_ready) begin
        accept_request(frame);
      end
    end
  end

  task automatic accept_request(frame_c frame);
    read_c rd = new();
    det_c  want;
    if (req_count >= frame.dets.size()) begin
      fail("read request beyond the list");
      return;
    end
    want = frame.dets[req_count];
    if (snap_rd.req.slot != frame.slot[0] || snap_rd.req.range != RANGE_W'(want.range)
        || snap_rd.req.doppler != DOPPLER_W'(want.doppler)) begin
      fail($sformatf(
           "request %0d for slot %0d cell (%0d, %0d), expected slot %0d cell (%0d, %0d)",
           req_count,
           snap_rd.req.slot,
           snap_rd.req.range,
           snap_rd.req.doppler,
           frame.slot,
           want.range,
           want.doppler
           ));
    end
    rd.det = want;
    rd.tag = snap_rd.req.tag;
    rd.due = cycle + $urandom_range(LATENCY_MAX, LATENCY_MIN);
    reads.push_back(rd);
    req_count++;
    outstanding++;
    if (outstanding > outstanding_max) begin
      outstanding_max = outstanding;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_rd.data_valid <= 1'b0;
      snap_rd.data_last  <= 1'b0;
      snap_rd.data_error <= 1'b0;
      snap_rd.data_tag   <= '0;
      snap_rd.data       <= '0;
      beat               <= 0;
    end else if (reads.size() != 0 && reads[0].due <= cycle && (beat == 0 || $urandom_range(
        99
      ) >= BEAT_GAP_PCT)) begin
      automatic read_c rd = reads[0];
      automatic int unsigned beats = frames[frame_index].beats();
      for (int lane = 0; lane < AXI_DATA_W / 32; lane++) begin
        snap_rd.data[32*lane+:32] <= rd.det.snapshot[8*beat+lane];
      end
      snap_rd.data_valid <= 1'b1;
      snap_rd.data_tag   <= 4'(rd.tag);
      snap_rd.data_error <= int'(beat) >= rd.det.err_first && int'(beat) <= rd.det.err_last;
      snap_rd.data_last  <= beat == beats - 1;
      if (beat == beats - 1) begin
        void'(reads.pop_front());
        landed_cycle.push_back(cycle);
        outstanding--;
        read_errors_sent += rd.det.read_error;
        format_errors_sent += rd.det.format_error;
        beat <= 0;
      end else begin
        // The burst after a 4 KB boundary has a latency of its own
        if (rd.det.split != 0 && beat + 1 == rd.det.split) begin
          rd.due = cycle + $urandom_range(SECOND_BURST_MAX, 1);
        end
        beat <= beat + 1;
      end
    end else begin
      snap_rd.data_valid <= 1'b0;
      snap_rd.data_last  <= 1'b0;
      snap_rd.data_error <= 1'b0;
    end
  end

  // Slots reserved inside the unit, for the report
  always @(posedge clk) begin
    if (rst_n && int'(dut.in_flight_q) > reserved_max) begin
      reserved_max <= dut.in_flight_q;
    end
  end

  // Element and meta consumers
  int unsigned bf_count;
  int unsigned dml_count;
  int unsigned el_count;
  int unsigned meta_count;
  int unsigned meta_cycle          [$];
  int unsigned read_error_events;
  int unsigned format_error_events;
  logic        bf_ready;
  logic        dml_ready;
  logic        el_ready;
  logic        meta_ready;

  assign bf_elem.ready  = bf_ready;
  assign dml_elem.ready = dml_ready;
  assign el_elem.ready  = el_ready;
  assign meta.ready     = meta_ready;

  always @(posedge clk) begin
    automatic frame_c frame = frames[frame_index];
    if (!rst_n) begin
      bf_ready   <= 1'b0;
      dml_ready  <= 1'b0;
      el_ready   <= 1'b0;
      meta_ready <= 1'b0;
    end else begin
      bf_ready   <= $urandom_range(99) < frame.bf_ready;
      dml_ready  <= $urandom_range(99) < frame.dml_ready;
      meta_ready <= $urandom_range(99) < frame.meta_ready;
      el_ready   <= $urandom_range(99) < frame.el_ready;
      if (bf_elem.valid && bf_elem.ready) begin
        check_elem("bf_elem", bf_count, bf_elem.data);
        check_rate(frame, bf_elem.data);
        bf_count++;
      end
      if (dml_elem.valid && dml_elem.ready) begin
        check_elem("dml_elem", dml_count, dml_elem.data);
        dml_count++;
      end
      if (el_elem.valid && el_elem.ready) begin
        check_elem("el_elem", el_count, el_elem.data);
        el_count++;
      end
      if (meta.valid && meta.ready) begin
        check_meta(frame, meta.data);
      end
      if (evt.snap_read_error) begin
        read_error_events++;
      end
      if (evt.snap_format_error) begin
        format_error_events++;
        if (!evt.snap_read_error) begin
          fail("format error event without a read error event");
        end
      end
    end
  end

  function automatic void check_elem(string name, int unsigned n, logic [ELEM_BITS-1:0] word);
    mrs_elem_t got;
    mrs_elem_t want;
    got  = word;
    want = expected[n];
    if (n >= elems_before + frames[frame_index].dets.size() * ELEMS) begin
      fail($sformatf("%s element %0d beyond the frame", name, n));
    end else if (got !== want) begin
      fail($sformatf(
           "%s element %0d: index %0d value (%0d, %0d) error %0b noise %h last %0b exponent %0d, expected index %0d value (%0d, %0d) error %0b noise %h last %0b exponent %0d",
           name,
           n,
           got.index,
           int'($signed(
             got.value.i
           )),
           int'($signed(
             got.value.q
           )),
           got.read_error,
           got.noise,
           got.last,
           int'($signed(
             got.ddm_exp
           )),
           want.index,
           int'($signed(
             want.value.i
           )),
           int'($signed(
             want.value.q
           )),
           want.read_error,
           want.noise,
           want.last,
           int'($signed(
             want.ddm_exp
           ))
           ));
    end
  endfunction

  // With every consumer ready, the 72 elements of a detection leave in 72 cycles
  int unsigned elem_first_cycle;

  function automatic void check_rate(frame_c frame, mrs_elem_t got);
    if (got.index == '0) begin
      elem_first_cycle = cycle;
    end else if (got.last && frame.free_running() && cycle - elem_first_cycle != ELEMS - 1) begin
      fail($sformatf("72 elements of a detection took %0d cycles", cycle - elem_first_cycle + 1));
    end
  endfunction

  function automatic void check_meta(frame_c frame, mrs_meta_t got);
    mrs_meta_t   want;
    int unsigned done;
    want = '0;
    if (meta_count < frame.dets.size()) begin
      det_c entry = frame.dets[meta_count];
      want.det.range         = RANGE_W'(entry.range);
      want.det.doppler       = DOPPLER_W'(entry.doppler);
      want.det.snr           = SNR_W'(entry.snr);
      want.det.noise         = NCI_W'(entry.noise);
      want.read_error        = entry.read_error;
      want.format_error      = entry.format_error;
      want.ddm.rotation      = TX_W'(entry.rotation);
      want.ddm.exp           = DDM_EXP_W'(entry.exponent);
      want.ddm.weak_rotation = entry.weak_rotation;
      want.ddm.doppler_full  = DOPPLER_FULL_W'(entry.doppler_full);
      want.vel.resolved      = entry.vel_resolved;
      want.vel.weak_rival    = entry.vel_weak;
      want.vel.k             = VEL_KS_W'(entry.vel_k);
      meta_cycle.push_back(cycle);
    end else begin
      want.is_end     = 1'b1;
      want.vel_no_map   = frame.no_map;
      want.tone_dropped = frame.tone_dropped;
      want.total      = DET_CNT_W'(frame.total);
      want.drops      = DET_CNT_W'(frame.drops);
    end
    if (got.tone_dropped !== want.tone_dropped) begin
      fail($sformatf("meta %0d: end %0b tone_dropped %0b, expected %0b", meta_count, got.is_end,
                     got.tone_dropped, want.tone_dropped));
    end
    if (got.vel !== want.vel || got.vel_no_map !== want.vel_no_map) begin
      fail($sformatf(
           "meta %0d: resolved %0b weak %0b k %0d no map %0b, expected resolved %0b weak %0b k %0d no map %0b",
           meta_count,
           got.vel.resolved,
           got.vel.weak_rival,
           int'(got.vel.k),
           got.vel_no_map,
           want.vel.resolved,
           want.vel.weak_rival,
           int'(want.vel.k),
           want.vel_no_map
           ));
    end else if (got.ddm !== want.ddm) begin
      fail($sformatf(
           "meta %0d: rotation %0d exponent %0d weak %0b Doppler %0d, expected rotation %0d exponent %0d weak %0b Doppler %0d",
           meta_count,
           got.ddm.rotation,
           int'($signed(
             got.ddm.exp
           )),
           got.ddm.weak_rotation,
           int'($signed(
             got.ddm.doppler_full
           )),
           want.ddm.rotation,
           int'($signed(
             want.ddm.exp
           )),
           want.ddm.weak_rotation,
           int'($signed(
             want.ddm.doppler_full
           ))
           ));
    end else if (got !== want) begin
      fail($sformatf(
           "meta %0d: end %0b cell (%0d, %0d) snr %0d noise %h error %0b format %0b total %0d drops %0d, expected end %0b cell (%0d, %0d) snr %0d noise %h error %0b format %0b total %0d drops %0d",
           meta_count,
           got.is_end,
           got.det.range,
           got.det.doppler,
           got.det.snr,
           got.det.noise,
           got.read_error,
           got.format_error,
           got.total,
           got.drops,
           want.is_end,
           want.det.range,
           want.det.doppler,
           want.det.snr,
           want.det.noise,
           want.read_error,
           want.format_error,
           want.total,
           want.drops
           ));
    end
    meta_count++;
    if (got.is_end) begin
      done = elems_before + frame.dets.size() * ELEMS;
      if (bf_count != done || dml_count != done || el_count != done) begin
        fail($sformatf(
             "end marker with %0d, %0d and %0d of %0d elements taken",
             bf_count,
             dml_count,
             el_count,
             done
             ));
      end
      report_frame(frame);
      elems_before = done;
      meta_count   = 0;
      frame_ended  = 1'b1;
    end
  endfunction

  function automatic void report_frame(frame_c frame);
    real period;
    $display(
      "tb_snap: frame %0d done at cycle %0d, %0d detections, max %0d reads outstanding, %0d slots reserved",
      frame_index, cycle, frame.dets.size(), outstanding_max, reserved_max);
    if (frame.unstalled && meta_cycle.size() > 1) begin
      period = real'(meta_cycle[$] - meta_cycle[0]) / real'(meta_cycle.size() - 1);
      $display("tb_snap: %s%0.1f cycles per detection with every consumer ready",
               frame.ddm ? $sformatf("DDM M %0d: ", frame.n_tx) : "", period);
      if (period > PERIOD_LIMIT) begin
        fail($sformatf("throughput %0.1f cycles per detection", period));
      end
      $display("tb_snap: first detection took %0d cycles from its last beat to its meta entry",
               meta_cycle[0] - landed_cycle[0]);
    end
    if (frame.dets.size() >= 2 * SLOTS && (outstanding_max != SLOTS || reserved_max != SLOTS)) begin
      fail($sformatf(
           "in flight reached %0d reads and %0d slots, expected %0d",
           outstanding_max,
           reserved_max,
           SLOTS
           ));
    end
    meta_cycle.delete();
    landed_cycle.delete();
    outstanding_max = 0;
    reserved_max    = 0;
  endfunction

  // Stop when nothing moves
  int unsigned idle_cycles;

  always @(posedge clk) begin
    if (rst_n && frame_active && !(snap_rd.data_valid || (det.valid && det.ready)
        || (bf_elem.valid && bf_elem.ready) || (dml_elem.valid && dml_elem.ready)
        || (el_elem.valid && el_elem.ready) || (meta.valid && meta.ready) || reads.size() != 0)) begin
      idle_cycles <= idle_cycles + 1;
    end else begin
      idle_cycles <= 0;
    end
    if (idle_cycles > STALL_LIMIT) begin
      $fatal(1, "tb_snap: no progress for %0d cycles in frame %0d", STALL_LIMIT, frame_index);
    end
  end

  task automatic finish();
    if (read_error_events != read_errors_sent) begin
      fail($sformatf(
           "%0d read error events for %0d failed snapshots", read_error_events, read_errors_sent));
    end
    if (format_error_events != format_errors_sent) begin
      fail($sformatf(
           "%0d format error events for %0d snapshots with a format error",
           format_error_events,
           format_errors_sent
           ));
    end
    if (el_count != bf_count || dml_count != bf_count) begin
      fail($sformatf("streams end at %0d, %0d and %0d elements", bf_count, dml_count, el_count));
    end
    $display("tb_snap: %0d elements on each stream, %0d read error events, %0d format error events",
             bf_count, read_error_events, format_error_events);
    if (errors != 0) begin
      $fatal(1, "tb_snap: FAIL %0d errors", errors);
    end
    $display("tb_snap: PASS");
    $finish;
  endtask

endmodule
