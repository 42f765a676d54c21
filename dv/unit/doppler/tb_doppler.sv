// Doppler unit testbench

module tb_doppler;
  import mrs_pkg::*;
  import mrs_tb_pkg::*;

  localparam int unsigned TIMEOUT = 4_000_000;

  logic   clk;
  logic   rst_n;
  longint cycle;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if stage ();
  mrs_wr_if rc_wr ();
  mrs_rd_if tile_rd ();
  mrs_wr_if dc_wr ();
  mrs_nci_if nci ();
  mrs_evt_if evt ();

  mrs_doppler u_dut (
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

  // Memory model; the range cube is loaded from a file, so its write port idles
  mrs_tb_mem u_mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .rc_wr  (rc_wr),
    .tile_rd(tile_rd),
    .dc_wr  (dc_wr)
  );

  assign rc_wr.req_valid  = 1'b0;
  assign rc_wr.req        = '0;
  assign rc_wr.data_valid = 1'b0;
  assign rc_wr.data       = '0;
  assign rc_wr.data_last  = 1'b0;

  // Settings
  string  dir;
  int     out_fd;
  int     failures;

  // Current frame
  int     frame_index;
  logic   frame_slot;
  bit     frame_bfp;
  int     frame_n_tx;
  int     frame_n_range;
  bit     frame_aborted;
  bit     frame_active;
  longint tiles_requested;
  longint units_written;
  longint read_beats;
  longint write_beats;
  longint busy_cycles;
  bit     pass_written [int];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(string message);
    $display("tb_doppler: FAIL frame %0d cycle %0d: %s", frame_index, cycle, message);
    $fdisplay(out_fd, "FAIL %0d %s", frame_index, message);
    failures++;
  endtask

  // Tile requests must belong to the running frame
  always @(posedge clk) begin
    if (rst_n && tile_rd.req_valid && tile_rd.req_ready) begin
      if (!frame_active || frame_aborted) fail("tile request outside a running frame");
      if (tile_rd.req.slot !== frame_slot) fail("tile request for the wrong slot");
      if (int'(tile_rd.req.block) >= frame_n_range / 2) fail("tile request beyond N_r");
      if (int'(tile_rd.req.tx) >= (frame_bfp ? (frame_n_tx + 1) / 2 : frame_n_tx)) begin
        fail("tile request beyond N_tx");
      end
      tiles_requested++;
    end
  end

  // Cube write requests must belong to the running frame
  always @(posedge clk) begin
    if (rst_n && dc_wr.req_valid && dc_wr.req_ready) begin
      if (!frame_active || frame_aborted) fail("cube write outside a running frame");
      if (dc_wr.req.slot !== frame_slot) fail("cube write for the wrong slot");
      if (int'(dc_wr.req.range) >= frame_n_range) fail("cube write beyond N_r");
      if (int'(dc_wr.req.group) >= (frame_bfp ? (frame_n_tx + 3) / 4 : (frame_n_tx + 1) / 2)) begin
        fail("cube write beyond the last group");
      end
    end
  end

  // Log the first cube write of every pass with its cycle
  always @(posedge clk) begin
    if (rst_n && frame_active && dc_wr.req_valid && dc_wr.req_ready) begin
      int pass_key;
      pass_key = (int'(dc_wr.req.range) / 2) * DC_GROUPS + int'(dc_wr.req.group);
      if (!pass_written.exists(pass_key)) begin
        pass_written[pass_key] = 1'b1;
        $fdisplay(out_fd, "WS %0d %0d %0d %0d", frame_index, dc_wr.req.range / 2, dc_wr.req.group,
                  cycle);
      end
    end
  end

  // Log every cube unit that the memory received
  always @(negedge clk) begin
    while (u_mem.dc_units.size() != 0) begin
      dc_unit_t unit;
      string    line;
      unit = u_mem.dc_units.pop_front();
      line = $sformatf("DC %0d %0d %0d %0d", frame_index, unit.req.range, unit.req.doppler,
                       unit.req.group);
      for (int beat = 0; beat < DC_UNIT_BEATS; beat++) begin
        line = {line, $sformatf(" %064h", unit.data[beat*AXI_DATA_W+:AXI_DATA_W])};
      end
      $fdisplay(out_fd, "%s", line);
      units_written++;
    end
  end

  // Memory traffic of the frame
  always @(posedge clk) begin
    if (rst_n && frame_active) begin
      busy_cycles <= busy_cycles + 1;
      if (tile_rd.data_valid) read_beats <= read_beats + 1;
      if (dc_wr.data_valid && dc_wr.data_ready) write_beats <= write_beats + 1;
    end
  end

  // Map writes and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (nci.wr) begin
        if (!frame_active || frame_aborted) fail("map write outside a running frame");
        $fdisplay(out_fd, "NCI %0d %0d %0d", frame_index, nci.addr, nci.data);
      end
      if (evt.doppler_overflow) begin
        if (evt.doppler_overflow_slot !== frame_slot) fail("saturation event with the wrong slot");
        $fdisplay(out_fd, "EV %0d OVF", frame_index);
      end
      if (evt.tile_read_error) begin
        if (evt.tile_read_error_slot !== frame_slot) fail("tile error event with the wrong slot");
        $fdisplay(out_fd, "EV %0d TRE", frame_index);
      end
      if (evt.dc_write_error) begin
        if (evt.dc_write_error_slot !== frame_slot) fail("write error event with the wrong slot");
        $fdisplay(out_fd, "EV %0d DWE", frame_index);
      end
      if (evt.tile_format_error) begin
        if (evt.tile_format_error_slot !== frame_slot) fail("format error event with the wrong slot");
        $fdisplay(out_fd, "EV %0d TFE", frame_index);
      end
      if (stage.done && !frame_active) fail("done without a frame");
      if (stage.done && (u_mem.writes_pending() != 0)) begin
        fail("done before every cube write was answered");
      end
    end
  end

  // Tables through the register block's port
  task automatic write_tables(string path);
    int fd;
    int id;
    int set;
    int index;
    int data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_doppler: cannot open %s", path);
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

  // Frame settings of a slot, with the other fields scrambled; a format below zero is
  // scrambled too
  task automatic set_context(logic slot, int bfp, int n_tx, int n_loop, int n_range, int shift,
                             int set);
    mrs_cfg_t settings;
    logic [319:0] noise;
    noise = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    settings = mrs_cfg_t'(noise[$bits(mrs_cfg_t)-1:0]);
    if (bfp >= 0) settings.cube_bfp = (bfp != 0);
    settings.n_tx = 4'(n_tx);
    settings.n_loop = 8'(n_loop);
    settings.n_range = 9'(n_range);
    settings.doppler_shift = 7'(shift);
    settings.table_set = 1'(set);
    cfg.ctx[slot] = settings;
  endtask

  function automatic int knob(string name, int default_value);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) value = default_value;
    return value;
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Run the frames listed in frames.txt
  task automatic run_frames();
    int fd;
    string kind;
    int slot;
    int aborted;
    int bfp;
    int n_tx;
    int n_loop;
    int n_range;
    int shift;
    int set;
    int reset_at;
    int block;
    int tx;
    int beat;
    int range;
    int doppler;
    int group;
    string rc_file;
    longint start_cycle;
    longint wait_cycles;
    fd = $fopen({dir, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_doppler: cannot open frames.txt");
    frame_index = 0;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "TE") begin
        void'($fscanf(fd, "%d %d %d", block, tx, beat));
        u_mem.fail_tile_beat(block, tx, beat);
      end else if (kind == "WE") begin
        void'($fscanf(fd, "%d %d %d", range, doppler, group));
        u_mem.fail_unit(range, doppler, group);
      end else if (kind == "F") begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %s",
            slot,
            aborted,
            bfp,
            n_tx,
            n_loop,
            n_range,
            shift,
            set,
            reset_at,
            rc_file
        ));
        if (rc_file != "-") u_mem.load({dir, "/", rc_file});
        set_context(1'(slot), bfp, n_tx, n_loop, n_range, shift, set);
        set_context(1'(!slot), -1, rand_range(1, 12), rand_range(1, 128), 2 * rand_range(1, 128),
                    rand_range(0, 127), rand_range(0, 1));
        u_mem.slot_bfp[slot] = (bfp != 0);
        u_mem.slot_loops[slot] = n_loop;
        frame_slot = 1'(slot);
        frame_bfp = (bfp != 0);
        frame_n_tx = n_tx;
        frame_n_range = n_range;
        frame_aborted = (aborted != 0);
        tiles_requested = 0;
        units_written = 0;
        read_beats = 0;
        write_beats = 0;
        busy_cycles = 0;
        pass_written.delete();
        repeat (rand_range(1, 20)) @(negedge clk);
        $display(
            "tb_doppler: frame %0d slot %0d %s n_tx %0d n_loop %0d n_range %0d shift %02h set %0d%s",
            frame_index, slot, bfp != 0 ? "BFP" : "16-bit", n_tx, n_loop, n_range, shift, set,
            aborted != 0 ? " aborted" : "");
        frame_active = 1'b1;
        stage.start = 1'b1;
        stage.frame = FRAME_W'(frame_index);
        stage.slot = 1'(slot);
        stage.aborted = (aborted != 0);
        start_cycle = cycle;
        @(negedge clk);
        stage.start = 1'b0;
        stage.aborted = $urandom_range(1);
        stage.slot = $urandom_range(1);
        // Scramble the settings in use once the frame has taken it
        set_context(1'(slot), -1, rand_range(1, 12), rand_range(1, 128), 2 * rand_range(1, 128),
                    rand_range(0, 127), rand_range(0, 1));
        if (reset_at > 0) begin
          repeat (reset_at) @(negedge clk);
          $display("tb_doppler: reset in frame %0d after %0d cycles", frame_index, reset_at);
          $fdisplay(out_fd, "RESET %0d", frame_index);
          apply_reset(3);
        end else begin
          wait_cycles = 0;
          while (!stage.done && wait_cycles < TIMEOUT) begin
            @(negedge clk);
            wait_cycles++;
          end
          if (!stage.done) fail("no done");
          $fdisplay(out_fd, "DONE %0d %0d %0d %0d", frame_index, cycle - start_cycle,
                    tiles_requested, units_written);
          $display("tb_doppler: frame %0d done after %0d cycles, %0d tiles, %0d units",
                   frame_index, cycle - start_cycle, tiles_requested, units_written);
          $display("tb_doppler: frame %0d memory: %0d read beats, %0d write beats in %0d cycles",
                   frame_index, read_beats, write_beats, busy_cycles);
          @(negedge clk);
        end
        frame_active = 1'b0;
        u_mem.clear_errors();
        frame_index++;
      end
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    u_mem.lat_min = knob("lat_min", 4);
    u_mem.lat_max = knob("lat_max", 40);
    u_mem.tile_ready_pct = knob("tile_ready", 50);
    u_mem.tile_gap_pct = knob("tile_gap", 20);
    u_mem.dc_req_ready_pct = knob("dc_req_ready", 60);
    u_mem.dc_data_ready_pct = knob("dc_data_ready", 60);
    u_mem.rsp_lat_min = knob("rsp_lat_min", 2);
    u_mem.rsp_lat_max = knob("rsp_lat_max", 60);
    u_mem.shared_bw = $test$plusargs("shared_bw");
    failures = 0;
    cycle = 0;
    frame_active = 1'b0;
    frame_aborted = 1'b0;
    frame_slot = 1'b0;
    frame_bfp = 1'b0;
    frame_n_tx = 0;
    frame_n_range = 0;
    frame_index = 0;
    out_fd = $fopen({dir, "/out.txt"}, "w");
    if (out_fd == 0) $fatal(1, "tb_doppler: cannot write out.txt");

    rst_n = 1'b0;
    stage.start = 1'b0;
    stage.frame = '0;
    stage.slot = 1'b0;
    stage.aborted = 1'b0;
    tbl.wr = 1'b0;
    tbl.id = '0;
    tbl.set = 1'b0;
    tbl.index = '0;
    tbl.data = '0;
    apply_reset(5);
    write_tables({dir, "/tables.txt"});
    run_frames();
    repeat (20) @(negedge clk);
    if (u_mem.errors != 0) fail($sformatf("%0d memory protocol errors", u_mem.errors));
    $fdisplay(out_fd, "END %0d", failures);
    $fclose(out_fd);
    if (failures != 0) begin
      $fatal(1, "tb_doppler: %0d failures", failures);
    end
    $display("tb_doppler: simulation finished");
    $finish;
  end

endmodule
