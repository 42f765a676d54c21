// Range and Doppler chain testbench

module tb_chain;
  import mrs_pkg::*;

  localparam int unsigned RC_BEATS = N_BLOCK_MAX * N_TX_MAX * N_LOOP_MAX * RC_UNIT_BEATS;
  localparam int unsigned LINE_SAMPLES = N_SAMP_MAX;
  localparam int unsigned TONE_SAMPLES = N_TX_MAX * N_LOOP_MAX * LINE_SAMPLES;
  localparam longint TIMEOUT = 20_000_000;
  localparam int unsigned LATENCY = 40;

  logic   clk;
  logic   rst_n;
  longint cycle;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_evt_if evt ();
  mrs_acq_if acq ();
  mrs_stage_if stage ();
  mrs_wr_if rc_wr ();
  mrs_rd_if tile_rd ();
  mrs_wr_if dc_wr ();
  mrs_nci_if nci ();
  mrs_hs_if #(
    .W($bits(mrs_smp_t))
  ) smp (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_range_fft u_range_fft (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .tbl  (tbl),
    .smp  (smp),
    .rc_wr(rc_wr),
    .acq  (acq),
    .evt  (evt)
  );

  mrs_doppler u_doppler (
    .clk    (clk),
    .rst_n  (rst_n),
    .cfg    (cfg),
    .tbl    (tbl),
    .stage  (stage),
    .tile_rd(tile_rd),
    .dc_wr  (dc_wr),
    .nci    (nci),
    .evt    (evt)
  );

  string                  dir;
  int                     out_fd;
  int                     failures;
  int                     range_sat;
  int                     doppler_sat;

  // Range cube of slot 0 and the tone lines of receiver 0
  logic  [AXI_DATA_W-1:0] rc_mem      [    RC_BEATS];
  logic  [          31:0] tone        [TONE_SAMPLES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Range-cube writes: four beats per unit, answered in order
  mrs_mreq_t                  rc_req_queue [$];
  logic      [AXI_DATA_W-1:0] rc_beat_queue[$];
  longint                     rc_rsp_queue [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rc_wr.req_ready  <= 1'b0;
      rc_wr.data_ready <= 1'b0;
      rc_wr.rsp_valid  <= 1'b0;
      rc_wr.rsp_error  <= 1'b0;
      rc_wr.rsp_tag    <= '0;
    end else begin
      if (rc_wr.req_valid && rc_wr.req_ready) rc_req_queue.push_back(rc_wr.req);
      if (rc_wr.data_valid && rc_wr.data_ready) rc_beat_queue.push_back(rc_wr.data);
      if (rc_req_queue.size() != 0 && rc_beat_queue.size() >= RC_UNIT_BEATS) begin
        mrs_mreq_t request;
        int base;
        request = rc_req_queue.pop_front();
        base = ((int'(request.block) * N_TX_MAX + int'(request.tx)) * N_LOOP_MAX
                + int'(request.loop)) * RC_UNIT_BEATS;
        for (int beat = 0; beat < RC_UNIT_BEATS; beat++) begin
          rc_mem[base+beat] = rc_beat_queue.pop_front();
        end
        rc_rsp_queue.push_back(cycle + LATENCY);
      end
      if (rc_rsp_queue.size() != 0 && rc_rsp_queue[0] <= cycle) begin
        void'(rc_rsp_queue.pop_front());
        rc_wr.rsp_valid <= 1'b1;
      end else begin
        rc_wr.rsp_valid <= 1'b0;
      end
      rc_wr.req_ready  <= 1'b1;
      rc_wr.data_ready <= 1'b1;
    end
  end

  // Tile reads after a fixed latency, one beat per cycle
  mrs_mreq_t tile_queue[$];
  longint    tile_due  [$];
  int        tile_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_rd.req_ready  <= 1'b0;
      tile_rd.data_valid <= 1'b0;
      tile_rd.data_last  <= 1'b0;
      tile_rd.data_error <= 1'b0;
      tile_rd.data_tag   <= '0;
      tile_beat          <= 0;
    end else begin
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        tile_queue.push_back(tile_rd.req);
        tile_due.push_back(cycle + LATENCY);
      end
      if (tile_queue.size() != 0 && tile_due[0] <= cycle) begin
        int base;
        base = (int'(tile_queue[0].block) * N_TX_MAX + int'(tile_queue[0].tx)) * TILE_BEATS;
        tile_rd.data_valid <= 1'b1;
        tile_rd.data       <= rc_mem[base+tile_beat];
        tile_rd.data_last  <= (tile_beat == TILE_BEATS - 1);
        tile_rd.data_tag   <= tile_queue[0].tag;
        if (tile_beat == TILE_BEATS - 1) begin
          tile_beat <= 0;
          void'(tile_queue.pop_front());
          void'(tile_due.pop_front());
        end else begin
          tile_beat <= tile_beat + 1;
        end
      end else begin
        tile_rd.data_valid <= 1'b0;
        tile_rd.data_last  <= 1'b0;
      end
      tile_rd.req_ready <= 1'b1;
    end
  end

  // Doppler-cube writes: keep the receiver-0 channel of each slot
  mrs_mreq_t                  dc_req_queue [$];
  logic      [AXI_DATA_W-1:0] dc_beat_queue[$];
  longint                     dc_rsp_queue [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_wr.req_ready  <= 1'b0;
      dc_wr.data_ready <= 1'b0;
      dc_wr.rsp_valid  <= 1'b0;
      dc_wr.rsp_error  <= 1'b0;
      dc_wr.rsp_tag    <= '0;
    end else begin
      if (dc_wr.req_valid && dc_wr.req_ready) dc_req_queue.push_back(dc_wr.req);
      if (dc_wr.data_valid && dc_wr.data_ready) dc_beat_queue.push_back(dc_wr.data);
      if (dc_req_queue.size() != 0 && dc_beat_queue.size() >= DC_UNIT_BEATS) begin
        mrs_mreq_t request;
        logic [AXI_DATA_W-1:0] beats[DC_UNIT_BEATS];
        request = dc_req_queue.pop_front();
        for (int beat = 0; beat < DC_UNIT_BEATS; beat++) begin
          beats[beat] = dc_beat_queue.pop_front();
        end
        // Receiver 0 of slot 2g is channel 0 of the unit, of slot 2g + 1 channel 16
        $fdisplay(out_fd, "%0d %0d %0d %08h", request.range, request.doppler, 2 * request.group,
                  beats[0][31:0]);
        $fdisplay(out_fd, "%0d %0d %0d %08h", request.range, request.doppler,
                  2 * request.group + 1, beats[2][31:0]);
        dc_rsp_queue.push_back(cycle + LATENCY);
      end
      if (dc_rsp_queue.size() != 0 && dc_rsp_queue[0] <= cycle) begin
        void'(dc_rsp_queue.pop_front());
        dc_wr.rsp_valid <= 1'b1;
      end else begin
        dc_wr.rsp_valid <= 1'b0;
      end
      dc_wr.req_ready  <= 1'b1;
      dc_wr.data_ready <= 1'b1;
    end
  end

  // Saturation events
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.range_overflow) range_sat++;
      if (evt.doppler_overflow) doppler_sat++;
      if (evt.rc_write_error || evt.tile_read_error || evt.dc_write_error) begin
        $display("tb_chain: FAIL memory error event");
        failures++;
      end
    end
  end

  task automatic write_tables(string path);
    int fd;
    int id;
    int set;
    int index;
    int data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_chain: cannot open %s", path);
    while ($fscanf(
        fd, "%d %d %d %h", id, set, index, data
    ) == 4) begin
      @(negedge clk);
      tbl.wr = 1'b1;
      tbl.id = TBL_ID_W'(id);
      tbl.set = 1'(set);
      tbl.index = TBL_INDEX_W'(index);
      tbl.data = data;
    end
    @(negedge clk);
    tbl.wr = 1'b0;
    $fclose(fd);
  endtask

  task automatic send(mrs_smp_t item);
    @(negedge clk);
    smp.valid = 1'b1;
    smp.data  = item;
    do begin
      @(posedge clk);
    end while (!smp.ready);
  endtask

  // Lines in stream order: loop, then slot, then receiver
  task automatic stream_frame();
    mrs_smp_t item;
    for (int loop = 0; loop < N_LOOP_MAX; loop++) begin
      for (int slot = 0; slot < N_TX_MAX; slot++) begin
        for (int receiver = 0; receiver < N_RX; receiver++) begin
          for (int n = 0; n < LINE_SAMPLES; n++) begin
            item = '0;
            if (receiver == 0) begin
              item.sample = mrs_cplx16_t'(tone[(slot*N_LOOP_MAX+loop)*LINE_SAMPLES+n]);
            end
            item.index     = SAMP_IDX_W'(n);
            item.rx        = RX_W'(receiver);
            item.tx        = TX_W'(slot);
            item.loop      = LOOP_W'(loop);
            item.line_last = (n == LINE_SAMPLES - 1);
            send(item);
          end
        end
      end
      if (loop % 16 == 15) $display("tb_chain: loop %0d streamed at cycle %0d", loop, cycle);
    end
    item = '0;
    item.frame_end = 1'b1;
    send(item);
    @(negedge clk);
    smp.valid = 1'b0;
  endtask

  initial begin
    longint waited;
    int range_shift;
    int doppler_shift;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    failures = 0;
    range_sat = 0;
    doppler_sat = 0;
    cycle = 0;
    $readmemh({dir, "/tone.hex"}, tone);
    out_fd = $fopen({dir, "/cube.txt"}, "w");
    if (out_fd == 0) $fatal(1, "tb_chain: cannot write cube.txt");

    rst_n = 1'b0;
    smp.valid = 1'b0;
    smp.data = '0;
    tbl.wr = 1'b0;
    tbl.id = '0;
    tbl.set = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    stage.start = 1'b0;
    stage.frame = '0;
    stage.slot = 1'b0;
    stage.aborted = 1'b0;
    cfg.ctx[0] = '0;
    cfg.ctx[1] = '0;
    cfg.ctx[0].n_tx = 4'(N_TX_MAX);
    cfg.ctx[0].n_loop = 8'(N_LOOP_MAX);
    cfg.ctx[0].n_samp = 9'(N_SAMP_MAX);
    cfg.ctx[0].n_range = 9'(N_RANGE_MAX);
    cfg.ctx[0].recip_ns = 16'd256;
    if (!$value$plusargs("range_shift=%h", range_shift)) range_shift = 'hFE;
    if (!$value$plusargs("doppler_shift=%h", doppler_shift)) doppler_shift = 'h3F;
    cfg.ctx[0].range_shift = 8'(range_shift);
    cfg.ctx[0].doppler_shift = 7'(doppler_shift);
    cfg.ctx[0].table_set = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    write_tables({dir, "/tables.txt"});
    $display("tb_chain: streaming a full-size frame");
    stream_frame();
    waited = 0;
    while (!acq.done && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!acq.done) $fatal(1, "tb_chain: acquisition never finished");
    $display("tb_chain: range cube done at cycle %0d, %0d range saturation events", cycle,
             range_sat);

    @(negedge clk);
    stage.start = 1'b1;
    @(negedge clk);
    stage.start = 1'b0;
    waited = 0;
    while (!stage.done && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!stage.done) $fatal(1, "tb_chain: Doppler never finished");
    $display("tb_chain: Doppler done at cycle %0d after %0d cycles, %0d Doppler saturation events",
             cycle, waited, doppler_sat);
    $fclose(out_fd);
    if (failures != 0) $fatal(1, "tb_chain: %0d failures", failures);
    $finish;
  end

endmodule
