// Range FFT unit testbench

module tb_range_fft;
  import mrs_pkg::*;

  localparam int unsigned TIMEOUT = 2_000_000;
  localparam int unsigned UNIT_BEATS = 4;

  logic clk;
  logic rst_n;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_wr_if rc_wr ();
  mrs_acq_if acq ();
  mrs_evt_if evt ();
  mrs_hs_if #(
    .W($bits(mrs_smp_t))
  ) smp (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_range_fft u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .tbl  (tbl),
    .smp  (smp),
    .rc_wr(rc_wr),
    .acq  (acq),
    .evt  (evt)
  );

  // Knobs, changed by the stimulus
  int unsigned             gap_pct = 0;
  int unsigned             req_pct = 100;
  int unsigned             data_pct = 100;
  int unsigned             err_pct = 0;
  int unsigned             order_mode = 0;
  int unsigned             lat_min = 4;
  int unsigned             lat_max = 4;

  int                      out_fd;
  int unsigned             errors = 0;
  longint unsigned         cycle = 0;
  bit                      in_reset = 1'b0;

  // Frames handed over and not yet done, per slot
  int unsigned             frames_open     [2];
  int unsigned             ends_sent       [2];

  // Engine model state
  mrs_mreq_t               req_queue       [$];
  logic            [255:0] beat_queue      [$];
  longint unsigned         due_queue       [$];
  logic                    err_queue       [$];
  logic                    slot_queue      [$];
  int unsigned             units_open      [2];

  always #1 clk = (clk === 1'b0);

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // Stream driver: inputs change on the falling edge
  mrs_tb_stream_src #(
    .W($bits(mrs_smp_t))
  ) u_src (
    .clk  (clk),
    .valid(smp.valid),
    .data (smp.data),
    .ready(smp.ready)
  );

  // Input rate of the first frame after each idle point. The pipeline takes
  // one sample per cycle in both cube formats, so with a source that never
  // pauses and an engine that is always ready no sample of that frame may
  // wait, also across the chirp boundaries. A frame that follows another
  // directly waits for the transform to empty at the frame end, so it is
  // only reported.
  longint unsigned rate_first = 0;
  longint unsigned rate_last = 0;
  longint unsigned rate_samples = 0;
  int unsigned     rate_armed = 0;
  int unsigned     rate_used = 0;
  int unsigned     rate_checked = 0;
  mrs_smp_t        rate_item;

  assign rate_item = mrs_smp_t'(smp.data);

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      rate_samples <= 0;
    end else if (smp.valid && smp.ready) begin
      if (rate_item.frame_end) begin
        rate_samples <= 0;
        if (rate_samples != 0) begin
          $display("input rate: slot %0d, %0d samples taken in %0d cycles", rate_item.slot,
                   rate_samples, rate_last - rate_first + 1);
          if ((rate_used != rate_armed) && (gap_pct == 0) && (req_pct == 100)
              && (data_pct == 100)) begin
            rate_checked <= rate_checked + 1;
            if ((rate_last - rate_first + 1) != rate_samples) begin
              fail("frame not taken at one sample per cycle");
            end
          end
          rate_used <= rate_armed;
        end
      end else begin
        if (rate_samples == 0) rate_first <= cycle;
        rate_last <= cycle;
        rate_samples <= rate_samples + 1;
      end
    end
  end

  task automatic send(input mrs_smp_t item);
    u_src.gap_pct = gap_pct;
    u_src.send(item);
  endtask

  task automatic stream_idle();
    u_src.idle();
  endtask

  task automatic wait_idle();
    int unsigned guard = 0;
    while ((frames_open[0] != 0) || (frames_open[1] != 0)) begin
      @(negedge clk);
      guard++;
      if (guard > TIMEOUT) begin
        fail("frames never finished");
        return;
      end
    end
  endtask

  task automatic wait_slot(input logic slot);
    int unsigned guard = 0;
    while (frames_open[slot] != 0) begin
      @(negedge clk);
      guard++;
      if (guard > TIMEOUT) begin
        fail("slot never released");
        return;
      end
    end
  endtask

  task automatic do_reset(input int unsigned cycles);
    in_reset = 1'b1;
    rst_n = 1'b0;
    u_src.idle();
    tbl.wr = 1'b0;
    repeat (cycles) @(negedge clk);
    req_queue.delete();
    beat_queue.delete();
    due_queue.delete();
    err_queue.delete();
    slot_queue.delete();
    units_open[0]  = 0;
    units_open[1]  = 0;
    frames_open[0] = 0;
    frames_open[1] = 0;
    ends_sent[0]   = 0;
    ends_sent[1]   = 0;
    $fdisplay(out_fd, "X");
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Read the stimulus and drive it
  initial begin : driver
    string       stim_path;
    string       out_path;
    int          fd;
    int          code;
    string       kind;
    int unsigned seed;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    int unsigned e;
    int unsigned f;
    int unsigned g;
    int          si;
    int          sq;
    mrs_smp_t    item;

    clk = 1'b0;
    rst_n = 1'b0;
    tbl.wr = 1'b0;
    tbl.id = '0;
    tbl.set = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    cfg.ctx[0] = '0;
    cfg.ctx[1] = '0;
    frames_open[0] = 0;
    frames_open[1] = 0;
    ends_sent[0] = 0;
    ends_sent[1] = 0;
    units_open[0] = 0;
    units_open[1] = 0;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (!$feof(
      fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind != "L") stream_idle();
      if (kind != "T") tbl.wr = 1'b0;
      if (kind == "P") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
        gap_pct = a;
        req_pct = b;
        data_pct = c;
        err_pct = d;
        order_mode = e;
        lat_min = f;
        lat_max = g;
      end else if (kind == "T") begin
        code = $fscanf(fd, "%d %d %d", a, b, c);
        tbl.wr = 1'b1;
        tbl.id = TBL_RANGE_WINDOW;
        tbl.set = a[0];
        tbl.index = 16'(b);
        tbl.data = 32'(c);
        @(negedge clk);
      end else if (kind == "C") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
        wait_slot(a[0]);
        cfg.ctx[a[0]].n_samp = 9'(b);
        cfg.ctx[a[0]].n_range = 9'(c);
        cfg.ctx[a[0]].range_shift = 8'(d);
        cfg.ctx[a[0]].table_set = e[0];
        cfg.ctx[a[0]].n_tx = 4'(f);
        cfg.ctx[a[0]].cube_bfp = g[0];
        // Unrelated fields get noise so that nothing depends on them
        cfg.ctx[a[0]].recip_ns = 16'($urandom);
        cfg.ctx[a[0]].doppler_shift = 7'($urandom);
        frames_open[a[0]]++;
        @(negedge clk);
      end else if (kind == "L") begin
        code = $fscanf(fd, "%d %d %d %d %d", a, b, c, d, e);
        for (int unsigned n = 0; n < e; n++) begin
          code = $fscanf(fd, "%d %d", si, sq);
          item = '0;
          item.sample.i = COND_W'(si);
          item.sample.q = COND_W'(sq);
          item.index = 8'(n);
          item.rx = 4'(a);
          item.tx = 4'(b);
          item.loop = 7'(c);
          item.slot = d[0];
          item.line_last = (n == e - 1);
          send(item);
        end
      end else if (kind == "E") begin
        code = $fscanf(fd, "%d %d", a, b);
        item = '0;
        item.frame_end = 1'b1;
        item.slot = a[0];
        item.aborted = b[0];
        // Unused fields of a marker carry noise
        item.sample = $bits(mrs_cond_t)'({$urandom, $urandom});
        item.rx = 4'($urandom);
        send(item);
        ends_sent[a[0]]++;
      end else if (kind == "W") begin
        wait_idle();
        rate_armed++;
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d", a);
        do_reset(a);
      end else begin
        $fatal(1, "bad stimulus record %s", kind);
      end
    end
    stream_idle();
    tbl.wr = 1'b0;
    wait_idle();
    repeat (50) @(negedge clk);
    if ((units_open[0] != 0) || (units_open[1] != 0)) fail("units left open");
    $fdisplay(out_fd, "Q");
    $fclose(out_fd);
    $display("tb_range_fft: %0d cycles, %0d frames checked for the input rate, %0d errors", cycle,
             rate_checked, errors);
    if (errors != 0) $fatal(1, "tb_range_fft failed");
    $finish;
  end

  // Engine model: take requests and beats, answer units in order
  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      rc_wr.req_ready  <= 1'b0;
      rc_wr.data_ready <= 1'b0;
    end else begin
      if (rc_wr.req_valid && rc_wr.req_ready) begin
        req_queue.push_back(rc_wr.req);
        slot_queue.push_back(rc_wr.req.slot);
        units_open[rc_wr.req.slot]++;
      end
      if (rc_wr.data_valid && rc_wr.data_ready) begin
        beat_queue.push_back(rc_wr.data);
        if (rc_wr.data_last != ((beat_queue.size() % UNIT_BEATS) == 0)) begin
          fail("data_last out of place");
        end
      end
      unique case (order_mode)
        1: begin
          // Request first: beats only for units whose request is in
          rc_wr.req_ready <= (($urandom % 100) < req_pct);
          rc_wr.data_ready <= (($urandom % 100) < data_pct)
                           && (beat_queue.size() < UNIT_BEATS * req_queue.size());
        end
        2: begin
          // Beats first: a request only once its beats are in
          rc_wr.data_ready <= (($urandom % 100) < data_pct);
          rc_wr.req_ready <= (($urandom % 100) < req_pct)
                          && (beat_queue.size() >= UNIT_BEATS * (req_queue.size() + 1));
        end
        default: begin
          rc_wr.req_ready  <= (($urandom % 100) < req_pct);
          rc_wr.data_ready <= (($urandom % 100) < data_pct);
        end
      endcase
    end
  end

  // Complete a unit once its request and beats are in
  always @(posedge clk) begin
    if (rst_n && !in_reset && (req_queue.size() != 0) && (beat_queue.size() >= UNIT_BEATS)) begin
      mrs_mreq_t       req;
      logic            err;
      longint unsigned due;
      req = req_queue.pop_front();
      err = (($urandom % 100) < err_pct);
      $fwrite(out_fd, "U %0d %0d %0d %0d %0d", req.slot, req.block, req.tx, req.loop, err);
      for (int unsigned k = 0; k < UNIT_BEATS; k++) begin
        $fwrite(out_fd, " %064x", beat_queue.pop_front());
      end
      $fwrite(out_fd, "\n");
      due = cycle + longint'(lat_min) + longint'($urandom % (lat_max - lat_min + 1));
      if ((due_queue.size() != 0) && (due <= due_queue[$])) due = due_queue[$] + 1;
      due_queue.push_back(due);
      err_queue.push_back(err);
    end
  end

  // Responses
  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      rc_wr.rsp_valid <= 1'b0;
      rc_wr.rsp_error <= 1'b0;
      rc_wr.rsp_tag   <= '0;
    end else if ((due_queue.size() != 0) && (due_queue[0] <= cycle)) begin
      logic slot;
      void'(due_queue.pop_front());
      slot = slot_queue.pop_front();
      rc_wr.rsp_valid <= 1'b1;
      rc_wr.rsp_error <= err_queue.pop_front();
      rc_wr.rsp_tag   <= 4'($urandom);
      units_open[slot]--;
    end else begin
      rc_wr.rsp_valid <= 1'b0;
      rc_wr.rsp_error <= 1'b0;
    end
  end

  // Events and frame completion
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (evt.range_overflow) $fdisplay(out_fd, "O %0d", evt.range_overflow_slot);
      if (evt.rc_write_error) $fdisplay(out_fd, "F %0d", evt.rc_write_error_slot);
      if (acq.done) begin
        $fdisplay(out_fd, "D %0d %0d", acq.done_slot, acq.done_aborted);
        if (ends_sent[acq.done_slot] == 0) fail("done before the frame end");
        if (units_open[acq.done_slot] != 0) fail("done with writes in flight");
        if (frames_open[acq.done_slot] == 0) fail("done for no open frame");
        else frames_open[acq.done_slot]--;
        if (ends_sent[acq.done_slot] != 0) ends_sent[acq.done_slot]--;
      end
    end
  end

  // Overall time limit
  initial begin : watchdog
    int unsigned limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 20_000_000;
    #(2 * limit);
    $display("ERROR: time limit");
    $fatal(1, "tb_range_fft timed out");
  end

endmodule
