// Ingest, range FFT and Doppler chain testbench

module tb_chain;
  import mrs_pkg::*;
  import mrs_tb_pkg::*;

  localparam int unsigned MAX_SAMPLES = N_TX_MAX * N_LOOP_MAX * N_RX * N_SAMP_MAX;
  localparam longint TIMEOUT = 20_000_000;

  logic   clk;
  logic   rst_n;
  longint cycle;

  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [AXIS_USER_W-1:0] s_axis_tuser;
  logic                   s_axis_tlast;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_evt_if evt ();
  mrs_acq_if acq ();
  mrs_tone_if tone ();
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

  mrs_ingest u_ingest (
    .clk          (clk),
    .rst_n        (rst_n),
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

  // Stream beats: TUSER, TLAST and TDATA
  mrs_tb_stream_src #(
    .W(AXIS_USER_W + 1 + AXIS_DATA_W)
  ) u_src (
    .clk  (clk),
    .valid(s_axis_tvalid),
    .data ({s_axis_tuser, s_axis_tlast, s_axis_tdata}),
    .ready(s_axis_tready)
  );

  mrs_tb_mem u_mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .rc_wr  (rc_wr),
    .tile_rd(tile_rd),
    .dc_wr  (dc_wr)
  );

  string        dir;
  int           out_fd;
  int           failures;
  int           range_sat;
  int           doppler_sat;
  int           line_errors;
  bit           full_units;
  bit           range_only;

  // Frame geometry
  int           n_tx;
  int           n_loop;
  int           n_samp;
  int           n_range;
  int           receivers;
  int           bfp;
  int           recip_ns;

  // Input lines of the first receivers, in (slot, loop, receiver, sample) order
  logic  [31:0] samples     [MAX_SAMPLES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Sequencer: admit every frame start to slot 0 in the cycle after its request
  always @(posedge clk) begin
    if (!rst_n) begin
      acq.grant <= 1'b0;
    end else begin
      acq.grant <= acq.req && !acq.grant;
    end
  end

  assign acq.slot = 1'b0;
  assign acq.frame = '0;
  assign acq.gen_pending = 1'b0;

  // Tone generator idle: no generated frames, no sums
  assign tone.gen_valid = 1'b0;
  assign tone.gen_user = '0;
  assign tone.gen_last = 1'b0;
  assign tone.sum_valid = 1'b0;
  assign tone.sum = '0;

  function automatic int knob(string name, int default_value);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) value = default_value;
    return value;
  endfunction

  // Doppler-cube units: whole units, or receiver 0 of each slot
  always @(negedge clk) begin
    while (u_mem.dc_units.size() != 0) begin
      dc_unit_t unit;
      string    line;
      unit = u_mem.dc_units.pop_front();
      if (full_units) begin
        line = $sformatf("U %0d %0d %0d", unit.req.range, unit.req.doppler, unit.req.group);
        for (int beat = 0; beat < DC_UNIT_BEATS; beat++) begin
          line = {line, $sformatf(" %064h", unit.data[beat*AXI_DATA_W+:AXI_DATA_W])};
        end
        $fdisplay(out_fd, "%s", line);
      end else begin
        // Receiver 0 of slot 2g is channel 0 of the unit, of slot 2g + 1 channel 16
        $fdisplay(out_fd, "%0d %0d %0d %08h", unit.req.range, unit.req.doppler, 2 * unit.req.group,
                  unit.data[31:0]);
        $fdisplay(out_fd, "%0d %0d %0d %08h", unit.req.range, unit.req.doppler,
                  2 * unit.req.group + 1, unit.data[2*AXI_DATA_W+:32]);
      end
    end
  end

  // Map writes and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (nci.wr && full_units) $fdisplay(out_fd, "NCI %0d %0d", nci.addr, nci.data);
      if (evt.range_overflow) range_sat++;
      if (evt.doppler_overflow) doppler_sat++;
      if (evt.rc_write_error || evt.tile_read_error || evt.dc_write_error) begin
        $display("tb_chain: FAIL memory error event");
        failures++;
      end
      if (evt.line_abort || evt.discard) line_errors++;
      if (acq.req && acq.req_generated) begin
        $display("tb_chain: FAIL generated frame requested");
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

  // Lines in stream order: loop, then slot, then receiver, two samples a beat
  task automatic stream_frame();
    mrs_tuser_t             user;
    logic [AXIS_DATA_W-1:0] beat;
    logic [31:0]            sample;
    for (int loop = 0; loop < n_loop; loop++) begin
      for (int slot = 0; slot < n_tx; slot++) begin
        for (int receiver = 0; receiver < N_RX; receiver++) begin
          for (int n = 0; n < n_samp; n++) begin
            sample = '0;
            if (receiver < receivers) begin
              sample = samples[((slot*n_loop+loop)*receivers+receiver)*n_samp+n];
            end
            beat[(n%2)*32+:32] = sample;
            if (n % 2 == 1) begin
              user.frame_start = (loop == 0) && (slot == 0) && (receiver == 0) && (n == 1);
              user.loop = LOOP_W'(loop);
              user.tx = TX_W'(slot);
              user.rx = RX_W'(receiver);
              u_src.send({user, n == n_samp - 1, beat});
            end
          end
        end
      end
      if (loop % 16 == 15) $display("tb_chain: loop %0d streamed at cycle %0d", loop, cycle);
    end
    u_src.idle();
  endtask

  // Range cube units of the frame, 16-bit format: four beats, beat 0 rightmost
  task automatic write_range_cube(string path);
    int fd;
    int key;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "tb_chain: cannot write %s", path);
    for (int block = 0; block < n_range / 2; block++) begin
      for (int slot = 0; slot < n_tx; slot++) begin
        for (int loop = 0; loop < n_loop; loop++) begin
          key = tile_key(block, slot, loop * RC_UNIT_BEATS);
          $fwrite(fd, "%0d %0d %0d ", block, slot, loop);
          for (int beat = RC_UNIT_BEATS - 1; beat >= 0; beat--) begin
            $fwrite(fd, "%064h", u_mem.tiles[key+beat]);
          end
          $fwrite(fd, "\n");
        end
      end
    end
    $fclose(fd);
  endtask

  initial begin
    longint waited;
    int     range_shift;
    int     doppler_shift;
    int     table_set;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    full_units = $test$plusargs("full");
    range_only = $test$plusargs("range_only");
    n_tx = knob("n_tx", N_TX_MAX);
    n_loop = knob("n_loop", N_LOOP_MAX);
    n_samp = knob("n_samp", N_SAMP_MAX);
    n_range = knob("n_range", N_RANGE_MAX);
    receivers = knob("receivers", 1);
    bfp = knob("bfp", 0);
    table_set = knob("table_set", 0);
    recip_ns = knob("recip_ns", (65536 + n_samp / 2) / n_samp);
    if (!$value$plusargs("range_shift=%h", range_shift)) range_shift = 'hFE;
    if (!$value$plusargs("doppler_shift=%h", doppler_shift)) doppler_shift = 'h3F;
    u_src.gap_pct = knob("gap", 0);
    u_mem.rc_req_ready_pct = knob("rc_ready", 100);
    u_mem.rc_data_ready_pct = knob("rc_ready", 100);
    u_mem.rc_rsp_lat_min = knob("lat_min", 40);
    u_mem.rc_rsp_lat_max = knob("lat_max", 40);
    u_mem.lat_min = knob("lat_min", 40);
    u_mem.lat_max = knob("lat_max", 40);
    u_mem.tile_ready_pct = knob("tile_ready", 100);
    u_mem.tile_gap_pct = knob("tile_gap", 0);
    u_mem.dc_req_ready_pct = knob("dc_ready", 100);
    u_mem.dc_data_ready_pct = knob("dc_ready", 100);
    u_mem.rsp_lat_min = knob("lat_min", 40);
    u_mem.rsp_lat_max = knob("lat_max", 40);
    failures = 0;
    range_sat = 0;
    doppler_sat = 0;
    line_errors = 0;
    cycle = 0;
    $readmemh({dir, "/samples.hex"}, samples, 0, n_tx * n_loop * receivers * n_samp - 1);
    out_fd = $fopen({dir, "/cube.txt"}, "w");
    if (out_fd == 0) $fatal(1, "tb_chain: cannot write cube.txt");

    rst_n = 1'b0;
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
    cfg.ctx[0].n_tx = 4'(n_tx);
    cfg.ctx[0].n_loop = 8'(n_loop);
    cfg.ctx[0].n_samp = 9'(n_samp);
    cfg.ctx[0].n_range = 9'(n_range);
    cfg.ctx[0].recip_ns = 16'(recip_ns);
    cfg.ctx[0].range_shift = 8'(range_shift);
    cfg.ctx[0].doppler_shift = 7'(doppler_shift);
    cfg.ctx[0].table_set = 1'(table_set);
    cfg.ctx[0].cube_bfp = (bfp != 0);
    cfg.configured = 1'b1;
    u_mem.slot_bfp[0] = (bfp != 0);
    u_mem.slot_loops[0] = n_loop;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    write_tables({dir, "/tables.txt"});
    $display("tb_chain: streaming a %s frame of %0d slots, %0d loops, %0d samples, %0d range bins, RECIP_NS %0d",
             bfp != 0 ? "BFP" : "16-bit", n_tx, n_loop, n_samp, n_range, recip_ns);
    stream_frame();
    waited = 0;
    while (!acq.done && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!acq.done) $fatal(1, "tb_chain: acquisition never finished");
    if (u_mem.rc_writes_pending() != 0) begin
      $display("tb_chain: FAIL range cube done with writes in flight");
      failures++;
    end
    if (line_errors != 0) begin
      $display("tb_chain: FAIL %0d line aborts or discarded beats in ingest", line_errors);
      failures++;
    end
    $display("tb_chain: range cube done at cycle %0d, %0d range saturation events", cycle,
             range_sat);

    // Doppler stage, or the range cube alone
    if (range_only) begin
      if (bfp != 0) $fatal(1, "tb_chain: the range cube is written out in the 16-bit format only");
      write_range_cube({dir, "/range_cube.txt"});
    end else begin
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
      if (u_mem.writes_pending() != 0) begin
        $display("tb_chain: FAIL Doppler done with writes in flight");
        failures++;
      end
      $display("tb_chain: Doppler done at cycle %0d after %0d cycles, %0d Doppler saturation events",
               cycle, waited, doppler_sat);
    end
    @(negedge clk);
    failures += u_mem.errors;
    $fdisplay(out_fd, "SAT %0d %0d", range_sat, doppler_sat);
    $fclose(out_fd);
    if (failures != 0) $fatal(1, "tb_chain: %0d failures", failures);
    $finish;
  end

endmodule
