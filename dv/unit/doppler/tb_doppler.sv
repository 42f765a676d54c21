// Doppler unit testbench

module tb_doppler;
  import mrs_pkg::*;

  localparam int unsigned RC_BEATS = N_BLOCK_MAX * N_TX_MAX * TILE_BEATS;
  localparam int unsigned TIMEOUT = 4_000_000;

  typedef struct {
    int block;
    int tx;
    logic [3:0] tag;
    longint ready_at;
  } tile_req_t;

  typedef struct {
    int   range;
    int   doppler;
    int   group;
    logic slot;
  } unit_req_t;

  typedef struct {
    longint ready_at;
    logic   error;
  } rsp_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if stage ();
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

  // Settings
  string                      dir;
  int                         out_fd;
  int                         lat_min;
  int                         lat_max;
  int                         tile_ready_pct;
  int                         tile_gap_pct;
  int                         dc_req_ready_pct;
  int                         dc_data_ready_pct;
  int                         rsp_lat_min;
  int                         rsp_lat_max;
  bit                         shared_bw;
  int                         failures;

  // Memory model state
  logic      [AXI_DATA_W-1:0] rc_mem            [RC_BEATS];
  bit                         tile_error        [int];
  bit                         write_error       [int];
  tile_req_t                  tile_queue        [       $];
  int                         tile_beat;
  unit_req_t                  unit_queue        [       $];
  logic      [AXI_DATA_W-1:0] beat_queue        [       $];
  rsp_t                       rsp_queue         [       $];
  int                         beats_in_unit;
  bit                         grant_read;

  // Current frame
  int                         frame_index;
  logic                       frame_slot;
  int                         frame_n_tx;
  int                         frame_n_range;
  bit                         frame_aborted;
  bit                         frame_active;
  longint                     tiles_requested;
  longint                     units_written;
  longint                     read_beats;
  longint                     write_beats;
  longint                     busy_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic int tile_key(int block, int tx, int beat);
    return (block * N_TX_MAX + tx) * TILE_BEATS + beat;
  endfunction

  function automatic int cell_key(int range, int doppler, int group);
    return (range * N_DOPPLER + doppler) * DC_GROUPS + group;
  endfunction

  task automatic fail(string message);
    $display("tb_doppler: FAIL frame %0d cycle %0d: %s", frame_index, cycle, message);
    $fdisplay(out_fd, "FAIL %0d %s", frame_index, message);
    failures++;
  endtask

  // Tile reads: requests queue up, beats follow in order after the latency
  always @(posedge clk) begin
    bit read_wants;
    bit deliver;
    if (!rst_n) begin
      tile_queue.delete();
      grant_read <= 1'b0;
      tile_beat <= 0;
      tile_rd.req_ready <= 1'b0;
      tile_rd.data_valid <= 1'b0;
      tile_rd.data_last <= 1'b0;
      tile_rd.data_error <= 1'b0;
    end else begin
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        tile_req_t request;
        if (!frame_active || frame_aborted) fail("tile request outside a running frame");
        if (tile_rd.req.slot !== frame_slot) fail("tile request for the wrong slot");
        if (int'(tile_rd.req.block) >= frame_n_range / 2) fail("tile request beyond N_r");
        if (int'(tile_rd.req.tx) >= frame_n_tx) fail("tile request beyond N_tx");
        request.block = int'(tile_rd.req.block);
        request.tx = int'(tile_rd.req.tx);
        request.tag = tile_rd.req.tag;
        request.ready_at = cycle + longint'(rand_range(lat_min, lat_max));
        tile_queue.push_back(request);
        tiles_requested++;
      end
      tile_rd.req_ready <= chance(tile_ready_pct);

      // Decide who gets the next beat slot when reads and writes share one beat per cycle
      read_wants = (tile_queue.size() != 0) && (tile_queue[0].ready_at <= cycle);
      if (shared_bw) begin
        if (read_wants && dc_wr.data_valid) begin
          deliver = !grant_read;
        end else begin
          deliver = read_wants;
        end
        grant_read <= deliver;
        dc_wr.data_ready <= !deliver;
      end else begin
        deliver = read_wants && chance(100 - tile_gap_pct);
      end

      if (deliver) begin
        int key;
        key = tile_key(tile_queue[0].block, tile_queue[0].tx, tile_beat);
        tile_rd.data_valid <= 1'b1;
        tile_rd.data <= rc_mem[key];
        tile_rd.data_error <= tile_error.exists(key);
        tile_rd.data_last <= (tile_beat == TILE_BEATS - 1);
        tile_rd.data_tag <= tile_queue[0].tag;
        if (tile_beat == TILE_BEATS - 1) begin
          tile_beat <= 0;
          void'(tile_queue.pop_front());
        end else begin
          tile_beat <= tile_beat + 1;
        end
      end else begin
        tile_rd.data_valid <= 1'b0;
        tile_rd.data_last <= 1'b0;
        tile_rd.data_error <= 1'b0;
        tile_rd.data <= 'x;
      end
    end
  end

  // Cube writes: pair requests with their four beats, answer in order
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_queue.delete();
      beat_queue.delete();
      rsp_queue.delete();
      beats_in_unit <= 0;
      dc_wr.req_ready <= 1'b0;
      dc_wr.data_ready <= 1'b0;
      dc_wr.rsp_valid <= 1'b0;
      dc_wr.rsp_error <= 1'b0;
      dc_wr.rsp_tag <= '0;
    end else begin
      if (dc_wr.req_valid && dc_wr.req_ready) begin
        unit_req_t request;
        if (!frame_active || frame_aborted) fail("cube write outside a running frame");
        request.range = int'(dc_wr.req.range);
        request.doppler = int'(dc_wr.req.doppler);
        request.group = int'(dc_wr.req.group);
        request.slot = dc_wr.req.slot;
        if (request.slot !== frame_slot) fail("cube write for the wrong slot");
        if (request.range >= frame_n_range) fail("cube write beyond N_r");
        if (request.group >= (frame_n_tx + 1) / 2) fail("cube write beyond the last group");
        unit_queue.push_back(request);
      end
      if (dc_wr.data_valid && dc_wr.data_ready) begin
        if (dc_wr.data_last !== (beats_in_unit == DC_UNIT_BEATS - 1))
          fail("cube write beat with a wrong last flag");
        beats_in_unit <= (beats_in_unit + 1) % DC_UNIT_BEATS;
        beat_queue.push_back(dc_wr.data);
      end
      if (unit_queue.size() != 0 && beat_queue.size() >= DC_UNIT_BEATS) begin
        unit_req_t request;
        rsp_t response;
        string line;
        request = unit_queue.pop_front();
        line = $sformatf("DC %0d %0d %0d %0d", frame_index, request.range, request.doppler,
                         request.group);
        for (int beat = 0; beat < DC_UNIT_BEATS; beat++) begin
          line = {line, $sformatf(" %064h", beat_queue.pop_front())};
        end
        $fdisplay(out_fd, "%s", line);
        units_written++;
        response.ready_at = cycle + longint'(rand_range(rsp_lat_min, rsp_lat_max));
        response.error =
            write_error.exists(cell_key(request.range, request.doppler, request.group));
        rsp_queue.push_back(response);
      end
      if (rsp_queue.size() != 0 && rsp_queue[0].ready_at <= cycle) begin
        rsp_t response;
        response = rsp_queue.pop_front();
        dc_wr.rsp_valid <= 1'b1;
        dc_wr.rsp_error <= response.error;
      end else begin
        dc_wr.rsp_valid <= 1'b0;
        dc_wr.rsp_error <= 1'b0;
      end
      dc_wr.req_ready <= chance(dc_req_ready_pct);
      if (!shared_bw) begin
        dc_wr.data_ready <= chance(dc_data_ready_pct);
      end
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
      if (stage.done && !frame_active) fail("done without a frame");
      if (stage.done && (unit_queue.size() != 0 || beat_queue.size() != 0 || rsp_queue.size() != 0)) begin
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

  // Frame settings of a slot, with the other fields scrambled
  task automatic set_context(logic slot, int n_tx, int n_loop, int n_range, int shift, int set);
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
    settings.n_tx = 4'(n_tx);
    settings.n_loop = 8'(n_loop);
    settings.n_range = 9'(n_range);
    settings.doppler_shift = 7'(shift);
    settings.table_set = 1'(set);
    cfg.ctx[slot] = settings;
  endtask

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
        tile_error[tile_key(block, tx, beat)] = 1'b1;
      end else if (kind == "WE") begin
        void'($fscanf(fd, "%d %d %d", range, doppler, group));
        write_error[cell_key(range, doppler, group)] = 1'b1;
      end else if (kind == "F") begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %s",
            slot,
            aborted,
            n_tx,
            n_loop,
            n_range,
            shift,
            set,
            reset_at,
            rc_file
        ));
        if (rc_file != "-") $readmemh({dir, "/", rc_file}, rc_mem);
        set_context(1'(slot), n_tx, n_loop, n_range, shift, set);
        set_context(1'(!slot), rand_range(1, 12), rand_range(1, 128), 2 * rand_range(1, 128),
                    rand_range(0, 127), rand_range(0, 1));
        frame_slot = 1'(slot);
        frame_n_tx = n_tx;
        frame_n_range = n_range;
        frame_aborted = (aborted != 0);
        tiles_requested = 0;
        units_written = 0;
        read_beats = 0;
        write_beats = 0;
        busy_cycles = 0;
        repeat (rand_range(1, 20)) @(negedge clk);
        $display(
            "tb_doppler: frame %0d slot %0d n_tx %0d n_loop %0d n_range %0d shift %02h set %0d%s",
            frame_index, slot, n_tx, n_loop, n_range, shift, set, aborted != 0 ? " aborted" : "");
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
        set_context(1'(slot), rand_range(1, 12), rand_range(1, 128), 2 * rand_range(1, 128),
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
        tile_error.delete();
        write_error.delete();
        frame_index++;
      end
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 4;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("tile_ready=%d", tile_ready_pct)) tile_ready_pct = 50;
    if (!$value$plusargs("tile_gap=%d", tile_gap_pct)) tile_gap_pct = 20;
    if (!$value$plusargs("dc_req_ready=%d", dc_req_ready_pct)) dc_req_ready_pct = 60;
    if (!$value$plusargs("dc_data_ready=%d", dc_data_ready_pct)) dc_data_ready_pct = 60;
    if (!$value$plusargs("rsp_lat_min=%d", rsp_lat_min)) rsp_lat_min = 2;
    if (!$value$plusargs("rsp_lat_max=%d", rsp_lat_max)) rsp_lat_max = 60;
    shared_bw = $test$plusargs("shared_bw");
    failures = 0;
    cycle = 0;
    frame_active = 1'b0;
    frame_aborted = 1'b0;
    frame_slot = 1'b0;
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
    $fdisplay(out_fd, "END %0d", failures);
    $fclose(out_fd);
    if (failures != 0) begin
      $fatal(1, "tb_doppler: %0d failures", failures);
    end
    $display("tb_doppler: simulation finished");
    $finish;
  end

endmodule
