// Ingest unit testbench

module tb_ingest;
  import mrs_pkg::*;

  localparam int unsigned DRAIN_CYCLES = 2000;

  typedef struct {
    int unsigned n_tx;
    int unsigned n_loop;
    int unsigned n_samp;
    int unsigned recip;
    int unsigned enable;
    longint unsigned threshold;
    int unsigned taper;
    int unsigned tone_add;
    int unsigned generated;
    int gen_fault;
  } frame_cfg_t;

  logic                   clk;
  logic                   rst_n;
  logic                   block_rst_n;
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [AXIS_USER_W-1:0] s_axis_tuser;
  logic                   s_axis_tlast;

  mrs_cfg_if cfg ();
  mrs_acq_if acq ();
  mrs_tone_if tone ();
  mrs_evt_if evt ();
  mrs_hs_if #(
    .W($bits(mrs_smp_t))
  ) smp (
    .clk  (clk),
    .rst_n(block_rst_n)
  );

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
    .axi_rst_n (1'b1),
    .unit_rst_n(block_rst_n)
  );

  mrs_ingest u_dut (
    .clk          (clk),
    .rst_n        (block_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .cfg          (cfg),
    .acq          (acq),
    .tone         (tone),
    .smp          (smp),
    .evt          (evt)
  );

  // Stream driver: inputs change on the falling edge
  mrs_tb_stream_src #(
    .W(AXIS_USER_W + 1 + AXIS_DATA_W)
  ) u_src (
    .clk  (clk),
    .valid(s_axis_tvalid),
    .data ({s_axis_tuser, s_axis_tlast, s_axis_tdata}),
    .ready(s_axis_tready)
  );

  // Knobs, changed by the stimulus
  int unsigned     gap_pct = 0;
  int unsigned     ready_pct = 100;
  int unsigned     grant_delay = 0;
  int unsigned     gen_gap_pct = 0;

  int              out_fd;
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_output = 0;
  frame_cfg_t      configs          [$];
  int unsigned     frame_count = 0;
  int unsigned     wait_count = 0;

  // Event counts of the current segment
  int unsigned     discards = 0;
  int unsigned     lines = 0;
  int unsigned     zeroed = 0;
  int unsigned     stalls = 0;
  int unsigned     stall_cycles = 0;
  int unsigned     abort_slots      [$];
  int unsigned     clip_rx          [$];

  always #1 clk = (clk === 1'b0);

  // The reset register starts from a random value, so the testbench's own
  // processes ignore the first edge
  logic live;

  assign live = block_rst_n && (cycle != 0);

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  task automatic send_beat(input logic [15:0] user, input logic last, input logic [31:0] w0,
                           input logic [31:0] w1);
    u_src.gap_pct = gap_pct;
    u_src.send({user, last, w1, w0});
  endtask

  // Write the counts of a segment
  task automatic dump_counts();
    $fwrite(out_fd, "N %0d %0d %0d %0d", discards, lines, zeroed, abort_slots.size());
    foreach (abort_slots[k]) $fwrite(out_fd, " %0d", abort_slots[k]);
    $fwrite(out_fd, "\nC");
    foreach (clip_rx[k]) $fwrite(out_fd, " %0d", clip_rx[k]);
    $fwrite(out_fd, "\n");
    if (stalls != stall_cycles) begin
      fail($sformatf("stall events %0d, cycles waiting for admission %0d", stalls, stall_cycles));
    end
    $display("segment: %0d discards, %0d lines, %0d zeroed, %0d aborts, %0d stall cycles",
             discards, lines, zeroed, abort_slots.size(), stalls);
    discards = 0;
    lines = 0;
    zeroed = 0;
    stalls = 0;
    stall_cycles = 0;
    abort_slots.delete();
    clip_rx.delete();
  endtask

  task automatic drain();
    while ((cycle - last_output) < DRAIN_CYCLES) @(negedge clk);
  endtask

  // Self-test requests from the stimulus: raised once the stream source has
  // had the given number of further beats accepted
  bit              selftest_armed = 1'b0;
  longint unsigned selftest_after = 0;
  int              gen_fault = -1;

  // Sequencer model: admit after a programmed delay, slots alternate. The
  // grant cycle's own req_generated says which kind of frame was admitted, and
  // the context learns it at the end of that cycle
  frame_cfg_t      granted;

  always @(posedge clk) begin
    if (!live) begin
      acq.grant <= 1'b0;
      acq.slot <= 1'b0;
      acq.gen_pending <= 1'b0;
      selftest_armed = 1'b0;
      wait_count = 0;
    end else begin
      if (selftest_armed && (u_src.accepted >= selftest_after)) begin
        acq.gen_pending <= 1'b1;
        selftest_armed = 1'b0;
      end
      if (acq.grant) begin
        acq.grant <= 1'b0;
        cfg.ctx[acq.slot].generated <= acq.req_generated;
        if (granted.generated[0] != acq.req_generated) begin
          fail($sformatf(
               "admission %0d out of order: generated %0d", frame_count - 1, acq.req_generated));
        end
        if (acq.req_generated) begin
          acq.gen_pending <= 1'b0;
          gen_fault = granted.gen_fault;
          $display("cycle %0d: generated frame admitted to slot %0d, %0d beats", cycle, acq.slot,
                   granted.n_samp / 2 * N_RX * granted.n_tx * granted.n_loop);
        end
      end else if (acq.req) begin
        stall_cycles++;
        if (wait_count >= grant_delay) begin
          frame_cfg_t c;
          logic       slot;
          slot = 1'(frame_count % 2);
          if (configs.size() == 0) begin
            fail("admission with no configuration left");
          end else begin
            c = configs.pop_front();
            granted = c;
            cfg.ctx[slot].n_tx <= 4'(c.n_tx);
            cfg.ctx[slot].n_loop <= 8'(c.n_loop);
            cfg.ctx[slot].n_samp <= 9'(c.n_samp);
            cfg.ctx[slot].recip_ns <= 16'(c.recip);
            cfg.ctx[slot].intf_enable <= c.enable[0];
            cfg.ctx[slot].intf_threshold <= 32'(c.threshold);
            cfg.ctx[slot].intf_taper <= 4'(c.taper);
            cfg.ctx[slot].n_range <= 9'($urandom);
            cfg.ctx[slot].range_shift <= 8'($urandom);
            cfg.ctx[slot].tone_add <= c.tone_add[0];
          end
          acq.grant <= 1'b1;
          acq.slot  <= slot;
          frame_count++;
          wait_count = 0;
        end else begin
          wait_count++;
        end
      end
    end
  end

  // Generator stub: the beats of a well-formed frame of the slot's geometry,
  // with the receiver tag of one beat flipped when the configuration asks for
  // a fault. A reset keeps the offer up until the first cycle after it
  logic            [AXIS_USER_W:0] gen_queue             [$];
  longint unsigned                 gen_taken = 0;
  bit                              gen_taken_now = 1'b0;
  bit                              gen_last_taken = 1'b0;
  bit                              gen_restart = 1'b0;
  bit                              gen_hold = 1'b0;
  bit                              gen_hold_reset = 1'b0;
  int unsigned                     gen_hold_cycles = 0;

  initial begin
    tone.gen_valid = 1'b0;
    tone.gen_user  = '0;
    tone.gen_last  = 1'b0;
  end

  always @(posedge clk) begin
    gen_taken_now  = 1'b0;
    gen_last_taken = 1'b0;
    if (tone.gen_valid && tone.gen_ready) begin
      gen_taken_now = 1'b1;
      gen_taken++;
      if (gen_queue.size() != 0) void'(gen_queue.pop_front());
      gen_last_taken = (gen_queue.size() == 0);
    end
    if (gen_hold && !live) gen_hold_reset = 1'b1;
    if (gen_hold && gen_hold_reset && live) gen_hold_cycles++;
    if (live && tone.gen_start) begin
      int         n_tx;
      int         n_loop;
      int         n_beats;
      int         index;
      mrs_tuser_t user;
      n_tx    = int'(cfg.ctx[tone.gen_slot].n_tx);
      n_loop  = int'(cfg.ctx[tone.gen_slot].n_loop);
      n_beats = int'(cfg.ctx[tone.gen_slot].n_samp) / 2;
      gen_queue.delete();
      index = 0;
      for (int l = 0; l < n_loop; l++) begin
        for (int t = 0; t < n_tx; t++) begin
          for (int x = 0; x < N_RX; x++) begin
            for (int b = 0; b < n_beats; b++) begin
              user.frame_start = (index == 0);
              user.loop = LOOP_W'(l);
              user.tx = TX_W'(t);
              user.rx = RX_W'(x);
              if (index == gen_fault) user.rx = user.rx ^ 4'h1;
              gen_queue.push_back({user, b == n_beats - 1});
              index++;
            end
          end
        end
      end
      gen_taken   = 0;
      gen_restart = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (gen_hold) begin
      if (gen_hold_cycles >= 1) begin
        gen_hold = 1'b0;
        gen_queue.delete();
        tone.gen_valid = 1'b0;
      end
    end else if (tone.gen_valid && !gen_taken_now && !gen_restart) begin
      // Keep the beat offered until it is taken
    end else if (gen_queue.size() == 0) begin
      tone.gen_valid = 1'b0;
    end else if (($urandom % 100) >= gen_gap_pct) begin
      tone.gen_valid = 1'b1;
      {tone.gen_user, tone.gen_last} = gen_queue[0];
    end else begin
      tone.gen_valid = 1'b0;
    end
    gen_restart = 1'b0;
  end

  // Tone stub: sums that are a fixed function of the request, returned
  // TONE_LATENCY cycles later. The model computes the same function
  function automatic mrs_tone_pair_t stub_sum(input mrs_tone_req_t r);
    mrs_tone_pair_t pair;
    for (int s = 0; s < 2; s++) begin
      int n;
      int k;
      int w;
      n = 2 * int'(r.beat) + s;
      k = n * 1031 + int'(r.rx) * 8191 + int'(r.tx) * 257 + int'(r.loop) * 131
        + int'(r.slot) * 4099 + int'(r.first) * 12345;
      w = ((int'(r.rx) + int'(r.beat)) % 7 == 3) ? 18 : 14;
      pair[s].i = TONE_SUM_W'((k % (1 << w)) - (1 << (w - 1)));
      pair[s].q = TONE_SUM_W'(((3 * k + 777) % (1 << w)) - (1 << (w - 1)));
    end
    return pair;
  endfunction

  logic           sum_valid_pipe    [TONE_LATENCY];
  mrs_tone_pair_t sum_pipe          [TONE_LATENCY];
  int unsigned    tone_requests = 0;

  always @(posedge clk) begin
    if (!live) begin
      for (int d = 0; d < TONE_LATENCY; d++) sum_valid_pipe[d] <= 1'b0;
    end else begin
      if (tone.req_valid) tone_requests++;
      sum_valid_pipe[0] <= tone.req_valid;
      sum_pipe[0] <= stub_sum(tone.req);
      for (int d = 1; d < TONE_LATENCY; d++) begin
        sum_valid_pipe[d] <= sum_valid_pipe[d-1];
        sum_pipe[d] <= sum_pipe[d-1];
      end
    end
  end

  assign tone.sum_valid = sum_valid_pipe[TONE_LATENCY-1];
  assign tone.sum = sum_pipe[TONE_LATENCY-1];

  // The stream is held from the cycle after the grant of a generated frame
  // until the cycle after its last beat was taken; an abort ends it earlier
  bit gen_window = 1'b0;
  int unsigned held_cycles = 0;
  int unsigned overtakes = 0;
  bit stream_waiting = 1'b0;

  // A stream frame start that asked for admission and is overtaken by a
  // generated request
  always @(posedge clk) begin
    if (!live) begin
      stream_waiting <= 1'b0;
    end else begin
      if (stream_waiting && acq.req && acq.req_generated && acq.grant) overtakes++;
      stream_waiting <= acq.req && !acq.grant && (!acq.req_generated || stream_waiting);
    end
  end

  always @(posedge clk) begin
    if (!live) begin
      gen_window <= 1'b0;
    end else begin
      if (gen_window && !evt.line_abort) begin
        if (s_axis_tready) fail("stream ready while the generator owns the input");
        if (s_axis_tvalid) held_cycles++;
      end
      if (acq.grant && acq.req_generated) begin
        gen_window <= 1'b1;
      end else if (gen_window && (gen_last_taken || evt.line_abort)) begin
        gen_window <= 1'b0;
      end
    end
  end

  // Output rate over the first frame that completes. A source that is not held
  // back sends two samples per cycle and the range FFT takes one, so with the
  // sink always ready every line after the first must find its half free.
  longint unsigned rate_first = 0;
  longint unsigned rate_last = 0;
  longint unsigned rate_samples = 0;
  bit              rate_done = 1'b0;
  mrs_smp_t        rate_item;

  assign rate_item = mrs_smp_t'(smp.data);

  always @(posedge clk) begin
    if (live && smp.valid && smp.ready && !rate_done) begin
      if (rate_item.frame_end) begin
        rate_done <= 1'b1;
        $display("output rate: %0d samples of the first frame sent in %0d cycles", rate_samples,
                 rate_last - rate_first + 1);
        if ((gap_pct == 0) && (ready_pct == 100) && ((rate_last - rate_first + 1) != rate_samples)) begin
          fail("first frame not sent at one sample per cycle");
        end
      end else begin
        if (rate_samples == 0) rate_first <= cycle;
        rate_last <= cycle;
        rate_samples <= rate_samples + 1;
      end
    end
  end

  // Output sink with random backpressure
  always @(posedge clk) begin
    if (!live) begin
      smp.ready <= 1'b0;
    end else begin
      mrs_smp_t item;
      item = mrs_smp_t'(smp.data);
      if (smp.valid && smp.ready) begin
        last_output = cycle;
        if (item.frame_end) begin
          $fdisplay(out_fd, "M %0d %0d", item.slot, item.aborted);
        end else begin
          logic signed [COND_W-1:0] value_i;
          logic signed [COND_W-1:0] value_q;
          value_i = item.sample.i;
          value_q = item.sample.q;
          $fdisplay(out_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d", item.index, item.rx, item.tx,
                    item.loop, item.slot, item.line_last, value_i, value_q);
        end
      end
      smp.ready <= (($urandom % 100) < ready_pct);
    end
  end

  // Events
  always @(posedge clk) begin
    if (live) begin
      if (evt.discard) discards++;
      if (evt.line_done) lines++;
      if (evt.interference) zeroed++;
      if (evt.stall) stalls++;
      if (evt.line_abort) abort_slots.push_back(evt.line_abort_slot);
      for (int x = 0; x < N_RX; x++) begin
        if (evt.clip[x]) clip_rx.push_back(x);
      end
    end
  end

  // Reset behaviour at the stream port. The block is in reset in the cycles
  // after rst_n is sampled low. From the second of them to the first cycle
  // after the reset, ready is low, and in the second cycle after it, with the
  // input buffer empty, ready is high. reset_seen[k] is set when the block was
  // in reset k cycles before the cycle that ends at this edge.
  logic [2:0] reset_seen = '0;

  always @(posedge clk) begin
    if (reset_seen[1] && s_axis_tready) fail("stream ready in reset or in the cycle after it");
    if (reset_seen[1] && tone.gen_valid && tone.gen_ready)
      fail("generated beat taken in reset or in the cycle after it");
    if (reset_seen[2] && !reset_seen[1] && !reset_seen[0] && !s_axis_tready)
      fail("stream not ready in the second cycle after reset");
    reset_seen <= {reset_seen[1:0], !rst_n};
  end

  // Read the stimulus and drive it
  initial begin : driver
    string              stim_path;
    string              cfg_path;
    string              out_path;
    int                 fd;
    int                 code;
    string              kind;
    int unsigned        seed;
    int unsigned        a;
    int unsigned        b;
    int unsigned        c;
    int unsigned        d;
    logic        [15:0] user;
    logic        [31:0] w0;
    logic        [31:0] w1;
    frame_cfg_t         fc;

    clk = 1'b0;
    rst_n = 1'b0;
    cfg.ctx[0] = '0;
    cfg.ctx[1] = '0;
    cfg.configured = 1'b0;
    acq.frame = '0;
    acq.gen_pending = 1'b0;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("cfg=%s", cfg_path)) $fatal(1, "no +cfg");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    fd = $fopen(cfg_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", cfg_path);
    while ($fscanf(
      fd,
      "%d %d %d %d %d %d %d %d %d %d",
      fc.n_tx,
      fc.n_loop,
      fc.n_samp,
      fc.recip,
      fc.enable,
      fc.threshold,
      fc.taper,
      fc.tone_add,
      fc.generated,
      fc.gen_fault
    ) == 10) begin
      configs.push_back(fc);
    end
    $fclose(fd);

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);

    // The first beat is offered in the first cycle after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (!$feof(
      fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind != "B") u_src.idle();
      if (kind == "P") begin
        code = $fscanf(fd, "%d %d %d %d", a, b, c, d);
        gap_pct = a;
        ready_pct = b;
        grant_delay = c;
        gen_gap_pct = d;
      end else if (kind == "G") begin
        code = $fscanf(fd, "%d", a);
        cfg.configured = a[0];
      end else if (kind == "B") begin
        code = $fscanf(fd, "%h %d %h %h", user, a, w0, w1);
        send_beat(user, a[0], w0, w1);
      end else if (kind == "T") begin
        code = $fscanf(fd, "%d", a);
        // A request while one is pending would have no effect
        while (selftest_armed || acq.gen_pending) @(negedge clk);
        selftest_after = u_src.accepted + a;
        selftest_armed = 1'b1;
        $display("self-test request after %0d more stream beats", a);
      end else if (kind == "W") begin
        code = $fscanf(fd, "%d", a);
        while (gen_taken < a) @(negedge clk);
        $display("generator handed %0d beats", gen_taken);
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d", a);
        // Reset in mid traffic with a beat offered from the cycle in which
        // rst_n falls to the one in which it rises. The reset clears the beat
        // wherever the block has taken it, so that it is never judged. The
        // generator stub keeps its offer up until the first cycle after reset.
        u_src.offer({16'h0005, 1'b0, {AXIS_DATA_W{1'b1}}});
        gen_hold_cycles = 0;
        gen_hold_reset = 1'b0;
        gen_hold = 1'b1;
        if (!tone.gen_valid) begin
          tone.gen_valid = 1'b1;
          tone.gen_user  = 16'h8000;
          tone.gen_last  = 1'b0;
        end
        rst_n = 1'b0;
        cfg.configured = 1'b0;
        repeat (a) @(negedge clk);
        dump_counts();
        $fdisplay(out_fd, "X");
        frame_count = 0;
        rst_n = 1'b1;
        u_src.idle();

        // The next beat is offered in the first cycle after reset
        @(negedge clk);
      end else begin
        $fatal(1, "bad stimulus record %s", kind);
      end
    end
    u_src.idle();
    drain();
    dump_counts();
    if (configs.size() != 0) fail($sformatf("%0d configurations never admitted", configs.size()));
    $fdisplay(out_fd, "K %0d %0d", overtakes, held_cycles);
    $fdisplay(out_fd, "Q");
    $fclose(out_fd);
    $display("tb_ingest: %0d cycles, %0d beats, %0d tone requests, %0d errors", cycle,
             u_src.accepted, tone_requests, errors);
    $display("generated frames: %0d overtook a waiting frame start, stream held for %0d cycles",
             overtakes, held_cycles);
    if (errors != 0) $fatal(1, "tb_ingest failed");
    $finish;
  end

  // Overall time limit
  initial begin : watchdog
    int unsigned limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 5_000_000;
    #(2 * limit);
    $display("ERROR: time limit");
    $fatal(1, "tb_ingest timed out");
  end

endmodule
