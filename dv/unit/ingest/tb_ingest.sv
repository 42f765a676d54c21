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

  int              out_fd;
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_output = 0;
  frame_cfg_t      configs           [$];
  int unsigned     frame_count = 0;
  int unsigned     wait_count = 0;

  // Event counts of the current segment
  int unsigned     discards = 0;
  int unsigned     lines = 0;
  int unsigned     zeroed = 0;
  int unsigned     stalls = 0;
  int unsigned     stall_cycles = 0;
  int unsigned     abort_slots       [$];
  int unsigned     clip_rx           [$];

  always #1 clk = (clk === 1'b0);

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

  // Sequencer model: admit after a programmed delay, slots alternate
  always @(posedge clk) begin
    if (!block_rst_n) begin
      acq.grant <= 1'b0;
      acq.slot  <= 1'b0;
      wait_count = 0;
    end else if (acq.grant) begin
      acq.grant <= 1'b0;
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
          cfg.ctx[slot].n_tx <= 4'(c.n_tx);
          cfg.ctx[slot].n_loop <= 8'(c.n_loop);
          cfg.ctx[slot].n_samp <= 9'(c.n_samp);
          cfg.ctx[slot].recip_ns <= 16'(c.recip);
          cfg.ctx[slot].intf_enable <= c.enable[0];
          cfg.ctx[slot].intf_threshold <= 32'(c.threshold);
          cfg.ctx[slot].intf_taper <= 4'(c.taper);
          cfg.ctx[slot].n_range <= 9'($urandom);
          cfg.ctx[slot].range_shift <= 8'($urandom);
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
    if (block_rst_n && smp.valid && smp.ready && !rate_done) begin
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
    if (!block_rst_n) begin
      smp.ready <= 1'b0;
    end else begin
      mrs_smp_t item;
      item = mrs_smp_t'(smp.data);
      if (smp.valid && smp.ready) begin
        last_output = cycle;
        if (item.frame_end) begin
          $fdisplay(out_fd, "M %0d %0d", item.slot, item.aborted);
        end else begin
          logic signed [15:0] value_i;
          logic signed [15:0] value_q;
          value_i = item.sample[15:0];
          value_q = item.sample[31:16];
          $fdisplay(out_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d", item.index, item.rx, item.tx,
                    item.loop, item.slot, item.line_last, value_i, value_q);
        end
      end
      smp.ready <= (($urandom % 100) < ready_pct);
    end
  end

  // Events
  always @(posedge clk) begin
    if (block_rst_n) begin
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

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("cfg=%s", cfg_path)) $fatal(1, "no +cfg");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    fd = $fopen(cfg_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", cfg_path);
    while ($fscanf(
      fd,
      "%d %d %d %d %d %d %d",
      fc.n_tx,
      fc.n_loop,
      fc.n_samp,
      fc.recip,
      fc.enable,
      fc.threshold,
      fc.taper
    ) == 7) begin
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
        code = $fscanf(fd, "%d %d %d", a, b, c);
        gap_pct = a;
        ready_pct = b;
        grant_delay = c;
      end else if (kind == "G") begin
        code = $fscanf(fd, "%d", a);
        cfg.configured = a[0];
      end else if (kind == "B") begin
        code = $fscanf(fd, "%h %d %h %h", user, a, w0, w1);
        send_beat(user, a[0], w0, w1);
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d", a);
        // Reset in mid traffic with a beat offered from the cycle in which
        // rst_n falls to the one in which it rises. The reset clears the beat
        // wherever the block has taken it, so that it is never judged.
        u_src.offer({16'h0005, 1'b0, {AXIS_DATA_W{1'b1}}});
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
    $fdisplay(out_fd, "Q");
    $fclose(out_fd);
    $display("tb_ingest: %0d cycles, %0d beats, %0d errors", cycle, u_src.accepted, errors);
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
