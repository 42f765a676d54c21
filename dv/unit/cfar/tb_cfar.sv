// CFAR unit testbench

module tb_cfar;
  import mrs_pkg::*;

  localparam int unsigned CELLS_MAX = N_RANGE_MAX * N_DOPPLER;
  localparam int unsigned ROW_OVERHEAD = 139;
  localparam int unsigned PIPE_SLACK = 40;
  localparam int unsigned PASSES_OVERFLOW = 8;
  localparam int unsigned WALK_SLACK = 40;
  localparam int unsigned VEL_SLACK = 200;
  localparam int unsigned RESET_CYCLES = 3;

  class frame_c;
    int unsigned        n_range;
    logic        [31:0] ctrl;
    logic        [15:0] scale;
    bit                 aborted;
    int unsigned        ready_pct;
    int unsigned        reset_at;
    int unsigned        length;
    int unsigned        total;
    int unsigned        drops;
    bit                 vel;
    bit                 no_map;
    bit                 passes;
    bit                 end_no_map;
    int unsigned        cells;
    int unsigned        vel_ready;
    int unsigned        res_delay;
    int unsigned        dilate_delay;
    int unsigned        vel_reset;
    bit                 tone_add;
    bit                 generated;
    int unsigned        check_range;
    int unsigned        check_doppler;
    bit                 tone_dropped;
    logic        [15:0] grid        [];
    mrs_det_t           expect_det  [];
    logic        [15:0] expect_entry[];
    mrs_vel_res_t       returned    [$];

    // A generated frame runs the disambiguation pass alone
    function automatic bit dilates();
      return passes && !generated;
    endfunction
  endclass

  logic clk;
  logic rst_n;

  mrs_cfg_if cfg ();
  mrs_stage_if stage ();
  mrs_stage_if angle ();
  mrs_nci_if nci ();
  mrs_evt_if evt ();
  mrs_vel_if vel ();
  mrs_hs_if #(
    .W($bits(mrs_det_msg_t))
  ) det (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_cfar dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .stage      (stage),
    .angle_stage(angle),
    .nci        (nci),
    .det        (det),
    .evt        (evt),
    .vel        (vel)
  );

  frame_c      frames           [$];
  int unsigned errors;
  int unsigned overflow_pulses;
  int unsigned done_pulses;
  int unsigned messages_checked;

  // State of the velocity unit stand-in, cleared at each stage start and reset
  frame_c          vel_frame;
  bit              vel_started;
  int unsigned     vel_requests;
  int unsigned     vel_results;
  int unsigned     vel_cells;
  bit              vel_last_seen;
  bit              vel_done_sent;
  bit              vel_dilated;
  longint unsigned vel_cycle;
  longint unsigned vel_start_cycle;
  longint unsigned vel_last_due;
  longint unsigned vel_done_at;
  longint unsigned vel_first_request;
  longint unsigned vel_last_result;
  longint unsigned vel_first_cell;
  longint unsigned vel_last_cell;
  longint unsigned vel_done_cycle;
  mrs_vel_res_t    vel_pending      [$];
  longint unsigned vel_due          [$];
  mrs_vel_res_t    vel_returned     [$];
  int unsigned     requests_checked;
  int unsigned     cells_checked;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Event counters
  always @(posedge clk) begin
    if (rst_n && evt.list_overflow) begin
      overflow_pulses++;
    end
    if (rst_n && stage.done) begin
      done_pulses++;
    end
  end

  task automatic fail(string message);
    errors++;
    $display("[cfar] ERROR: %s", message);
    if (errors > 20) begin
      $fatal(1, "[cfar] too many errors");
    end
  endtask

  task automatic vel_clear();
    vel_requests      = 0;
    vel_results       = 0;
    vel_cells         = 0;
    vel_last_seen     = 1'b0;
    vel_done_sent     = 1'b0;
    vel_dilated       = 1'b0;
    vel_start_cycle   = vel_cycle;
    vel_last_due      = 0;
    vel_first_request = 0;
    vel_last_result   = 0;
    vel_first_cell    = 0;
    vel_last_cell     = 0;
    vel_done_cycle    = 0;
    vel_pending.delete();
    vel_due.delete();
    vel_returned.delete();
  endtask

  // Take a request: compare it with the listed entry, choose its result and when it returns
  task automatic vel_request();
    int unsigned     index;
    longint unsigned due;
    index = vel_requests;
    if (index >= vel_frame.length) begin
      fail($sformatf("request %0d beyond the list of %0d", index, vel_frame.length));
    end else if ((vel.req.range != vel_frame.expect_det[index].range)
                 || (vel.req.doppler != vel_frame.expect_det[index].doppler)
                 || (vel.req.noise != vel_frame.expect_det[index].noise)
                 || (vel.req.entry != vel_frame.expect_entry[index])) begin
      fail($sformatf(
           "request %0d: got r %0d d %0d noise %04h entry %04h, want r %0d d %0d noise %04h entry %04h",
           index,
           vel.req.range,
           vel.req.doppler,
           vel.req.noise,
           vel.req.entry,
           vel_frame.expect_det[index].range,
           vel_frame.expect_det[index].doppler,
           vel_frame.expect_det[index].noise,
           vel_frame.expect_entry[index]
           ));
    end
    if (index == 0) begin
      vel_first_request = vel_cycle - vel_start_cycle;
    end
    due = vel_cycle + longint'($urandom_range(vel_frame.res_delay, 1));
    if (due <= vel_last_due) begin
      due = vel_last_due + 1;
    end
    vel_last_due = due;
    vel_pending.push_back(mrs_vel_res_t'($urandom()));
    vel_due.push_back(due);
    vel_requests++;
    requests_checked++;
  endtask

  // Take a dilation cell: scan order, map entry and the last flag
  task automatic vel_cell();
    int unsigned index;
    int unsigned delay;
    index = vel_cells;
    if (index == 0) begin
      vel_first_cell = vel_cycle - vel_start_cycle;
      if ((vel_results != vel_frame.length) || (vel_due.size() != 0) || vel.res_valid) begin
        fail($sformatf("dilation cell before the last result (%0d of %0d returned)", vel_results,
                       vel_frame.length));
      end
    end
    if (index >= vel_frame.cells) begin
      fail($sformatf("dilation cell %0d beyond the %0d of the map", index, vel_frame.cells));
    end else if ((vel.cell_data.range != RANGE_W'(index / N_DOPPLER))
                 || (vel.cell_data.doppler != DOPPLER_W'(index % N_DOPPLER))
                 || (vel.cell_data.value != vel_frame.grid[index])
                 || (vel.cell_data.last != (index + 1 == vel_frame.cells))) begin
      fail($sformatf("dilation cell %0d: got r %0d d %0d value %04h last %0d, want %04h last %0d",
                     index, vel.cell_data.range, vel.cell_data.doppler, vel.cell_data.value,
                     vel.cell_data.last, vel_frame.grid[index], index + 1 == vel_frame.cells));
    end
    vel_cells++;
    cells_checked++;
    if (vel.cell_data.last) begin
      vel_last_cell = vel_cycle - vel_start_cycle;
      vel_last_seen = 1'b1;
      delay = (vel_frame.dilate_delay > 1) ? $urandom_range(vel_frame.dilate_delay,
                                                            (vel_frame.dilate_delay + 1) / 2) : 1;
      vel_done_at = vel_cycle + longint'(delay);
    end
  endtask

  // Velocity unit stand-in: requests under random ready, results in order after
  // a random delay, cells checked against the map, dilate_done after the last cell
  always @(posedge clk) begin
    vel_cycle++;
    if (!rst_n) begin
      vel_clear();
      vel.req_ready   <= 1'b0;
      vel.res_valid   <= 1'b0;
      vel.dilate_done <= 1'b0;
    end else begin
      vel.res_valid   <= 1'b0;
      vel.dilate_done <= 1'b0;
      // no_map holds the wrong value up to the start cycle, because the unit
      // gives it only from the cycle after the start
      if (stage.start) begin
        vel_clear();
        vel_started = 1'b1;
        vel.no_map <= vel_frame.no_map;
      end else if ((vel_frame != null) && !vel_started) begin
        vel.no_map <= !vel_frame.no_map;
      end
      if (vel.dilate_done) begin
        vel_dilated    = 1'b1;
        vel_done_cycle = vel_cycle - vel_start_cycle;
      end
      if ((vel.req_valid || vel.cell_valid) && ((vel_frame == null) || !vel_frame.passes)) begin
        fail("velocity link active in a frame without the passes");
      end else if (vel.cell_valid && !vel_frame.dilates()) begin
        fail("dilation cell in a generated frame");
      end else begin
        if (vel.req_valid && vel.req_ready) begin
          vel_request();
        end
        if (vel.cell_valid) begin
          vel_cell();
        end
      end
      if ((vel_due.size() != 0) && (vel_due[0] <= vel_cycle)) begin
        vel.res_valid <= 1'b1;
        vel.res       <= vel_pending[0];
        vel_returned.push_back(vel_pending.pop_front());
        void'(vel_due.pop_front());
        vel_results++;
        vel_last_result = vel_cycle - vel_start_cycle;
      end
      if (vel_last_seen && !vel_done_sent && (vel_cycle >= vel_done_at)) begin
        vel.dilate_done <= 1'b1;
        vel_done_sent = 1'b1;
      end
      if (stage.done && (vel_frame != null) && vel_frame.dilates()
          && !(vel_dilated && (vel_cells == vel_frame.cells) && (vel_results == vel_frame.length))) begin
        fail($sformatf("stage done before both passes: %0d results, %0d cells, dilate_done %0d",
                       vel_results, vel_cells, vel_dilated));
      end
      if (stage.done && (vel_frame != null) && vel_frame.passes && vel_frame.generated
          && ((vel_results != vel_frame.length) || (vel_cells != 0))) begin
        fail($sformatf("generated frame done with %0d of %0d results and %0d cells", vel_results,
                       vel_frame.length, vel_cells));
      end
      vel.req_ready <= ($urandom_range(99) < ((vel_frame == null) ? 50 : vel_frame.vel_ready));
    end
  end

  // Read frames and expected lists
  task automatic load(string path);
    int fd;
    int count;
    int code;
    int unsigned row;
    int unsigned col;
    int unsigned snr;
    logic [15:0] noise;
    logic [15:0] entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "[cfar] cannot open %s", path);
    end
    code = $fscanf(fd, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_c frame;
      int unsigned aborted;
      int unsigned vel_on;
      int unsigned no_map;
      int unsigned passes;
      int unsigned end_no_map;
      int unsigned tone_add;
      int unsigned generated;
      int unsigned tone_dropped;
      frame = new();
      code = $fscanf(
          fd,
          " frame %d %h %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          frame.n_range,
          frame.ctrl,
          frame.scale,
          aborted,
          frame.ready_pct,
          frame.reset_at,
          frame.length,
          frame.total,
          frame.drops,
          vel_on,
          no_map,
          passes,
          end_no_map,
          frame.cells,
          frame.vel_ready,
          frame.res_delay,
          frame.dilate_delay,
          frame.vel_reset,
          tone_add,
          generated,
          frame.check_range,
          frame.check_doppler,
          tone_dropped
      );
      if (code != 23) begin
        $fatal(1, "[cfar] bad frame header %0d", f);
      end
      frame.aborted    = (aborted != 0);
      frame.vel        = (vel_on != 0);
      frame.no_map     = (no_map != 0);
      frame.passes     = (passes != 0);
      frame.end_no_map = (end_no_map != 0);
      frame.tone_add     = (tone_add != 0);
      frame.generated    = (generated != 0);
      frame.tone_dropped = (tone_dropped != 0);
      frame.grid = new[frame.n_range * N_DOPPLER];
      for (int i = 0; i < frame.n_range * N_DOPPLER; i++) begin
        code = $fscanf(fd, "%h", frame.grid[i]);
      end
      frame.expect_det   = new[frame.length];
      frame.expect_entry = new[frame.length];
      for (int i = 0; i < frame.length; i++) begin
        code                        = $fscanf(fd, "%d %d %d %h %h", row, col, snr, noise, entry);
        frame.expect_det[i].range   = RANGE_W'(row);
        frame.expect_det[i].doppler = DOPPLER_W'(col);
        frame.expect_det[i].snr     = SNR_W'(snr);
        frame.expect_det[i].noise   = noise;
        frame.expect_entry[i]       = entry;
      end
      frames.push_back(frame);
    end
    $fclose(fd);
  endtask

  // Doppler writes in a scrambled order with random gaps
  task automatic write_map(frame_c frame);
    int unsigned cells;
    int unsigned index;
    cells = frame.n_range * N_DOPPLER;
    index = 0;
    for (int i = 0; i < cells; i++) begin
      while ($urandom_range(
          99
      ) < 20) begin
        @(posedge clk);
        nci.wr <= 1'b0;
      end
      @(posedge clk);
      nci.wr   <= 1'b1;
      nci.addr <= NCI_ADDR_W'(index);
      nci.data <= frame.grid[index];
      index = (index + 7919) % cells;
    end
    @(posedge clk);
    nci.wr <= 1'b0;
  endtask

  // Frame context of the slot; the other slot holds noise
  task automatic set_context(frame_c frame, bit slot);
    mrs_cfg_t context_cfg;
    mrs_cfg_t other;
    context_cfg = '0;
    for (int i = 0; i < ($bits(mrs_cfg_t) + 31) / 32; i++) begin
      other = (other << 32) | $bits(mrs_cfg_t)'($urandom());
    end
    context_cfg.n_range            = 9'(frame.n_range);
    context_cfg.cfar_os            = frame.ctrl[0];
    context_cfg.cfar_guard_range   = frame.ctrl[5:4];
    context_cfg.cfar_guard_doppler = frame.ctrl[9:8];
    context_cfg.cfar_train_range   = frame.ctrl[15:12];
    context_cfg.cfar_train_doppler = frame.ctrl[19:16];
    context_cfg.cfar_os_k          = frame.ctrl[28:24];
    context_cfg.cfar_scale         = frame.scale;
    context_cfg.vel                = frame.vel;
    context_cfg.tone_add           = frame.tone_add;
    context_cfg.generated          = frame.generated;
    context_cfg.check_range        = RANGE_W'(frame.check_range);
    context_cfg.check_doppler      = DOPPLER_W'(frame.check_doppler);
    cfg.ctx[slot]                  = context_cfg;
    cfg.ctx[!slot]                 = other;
  endtask

  // Stage start from this edge on
  task automatic drive_start(frame_c frame, int unsigned number, bit slot);
    stage.start   <= 1'b1;
    stage.frame   <= FRAME_W'(number);
    stage.slot    <= slot;
    stage.aborted <= frame.aborted;
    @(posedge clk);
    stage.start   <= 1'b0;
    stage.aborted <= 1'b0;
  endtask

  task automatic pulse_start(frame_c frame, int unsigned number, bit slot);
    @(posedge clk);
    drive_start(frame, number, slot);
  endtask

  function automatic int unsigned pass_cycles(frame_c frame);
    int unsigned reach;
    int unsigned train;
    train = int'(frame.ctrl[19:16]);
    train = (train == 0) ? 1 : (train > 8) ? 8 : train;
    reach = int'(frame.ctrl[9:8]) + train;
    return frame.n_range * (ROW_OVERHEAD + reach);
  endfunction

  // Both velocity passes under the link timing of the frame
  function automatic int unsigned vel_cycles(frame_c frame);
    int unsigned per_request;
    per_request = 100 / ((frame.vel_ready == 0) ? 1 : frame.vel_ready) + 2;
    return frame.length * per_request + frame.res_delay + frame.cells + frame.dilate_delay + VEL_SLACK;
  endfunction

  // Velocity pass in which the frame takes its reset
  function automatic bit reset_due(frame_c frame);
    case (frame.vel_reset)
      1: return (vel_requests >= (frame.length + 1) / 2) && (vel_results < frame.length);
      2: return vel_cells >= frame.cells / 2;
      default: return vel_last_seen && !vel_done_sent;
    endcase
  endfunction

  function automatic string reset_place(frame_c frame);
    case (frame.vel_reset)
      1: return $sformatf("after %0d of %0d requests", vel_requests, frame.length);
      2: return $sformatf("after %0d of %0d dilation cells", vel_cells, frame.cells);
      default: return "while dilate_done is awaited";
    endcase
  endfunction

  // Reset inside a velocity pass, then the stage starts again in the first
  // cycle after the reset on the map that the unit still holds
  task automatic reset_in_pass(frame_c frame, int unsigned number, bit slot, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!reset_due(frame)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("frame %0d: velocity pass %0d not reached for the reset", number,
                       frame.vel_reset));
        return;
      end
    end
    $display("[cfar] frame %0d: reset %s, start again in the first cycle after it", number,
             reset_place(frame));
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    overflow_pulses = 0;
    drive_start(frame, number, slot);
  endtask

  // Detection stage of one frame
  task automatic detect(frame_c frame, int unsigned number);
    int unsigned cycles;
    int unsigned limit;
    int unsigned dones;
    bit          slot;
    slot = number[0];
    set_context(frame, slot);
    vel_frame   = frame;
    vel_started = 1'b0;
    vel_clear();

    if (frame.reset_at != 0) begin
      pulse_start(frame, number, slot);
      repeat (frame.reset_at) @(posedge clk);
      $display("[cfar] frame %0d: reset after %0d cycles of the pass", number, frame.reset_at);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      write_map(frame);
    end

    limit = frame.aborted ? 8 : pass_cycles(frame) + PIPE_SLACK;
    if (frame.total > DET_MAX) begin
      limit = PASSES_OVERFLOW * limit + 6 * WALK_SLACK;
    end
    if (frame.passes) begin
      limit += vel_cycles(frame);
    end
    overflow_pulses = 0;
    dones = done_pulses;
    pulse_start(frame, number, slot);
    if (frame.vel_reset != 0) begin
      reset_in_pass(frame, number, slot, limit);
    end
    cycles = 1;
    while (done_pulses == dones) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        fail($sformatf("frame %0d: no done within %0d cycles", number, limit));
        return;
      end
    end
    repeat (3) @(posedge clk);
    if (done_pulses != dones + 1) begin
      fail($sformatf("frame %0d: %0d done pulses", number, done_pulses - dones));
    end
    if (overflow_pulses != ((frame.total > DET_MAX) ? 1 : 0)) begin
      fail($sformatf("frame %0d: %0d overflow pulses", number, overflow_pulses));
    end
    $display("[cfar] frame %0d: detection done in %0d cycles, limit %0d, one pass of rows %0d",
             number, cycles, limit, pass_cycles(frame));
    if (frame.passes && frame.generated) begin
      $display("[cfar] frame %0d: generated, %0d requests from cycle %0d, last result at %0d, no dilation pass, done at %0d",
               number, vel_requests, vel_first_request, vel_last_result, cycles);
    end else if (frame.passes) begin
      $display("[cfar] frame %0d: %0d requests from cycle %0d, last result at %0d, %0d cells from %0d to %0d, dilate_done at %0d, done at %0d",
               number, vel_requests, vel_first_request, vel_last_result, vel_cells,
               vel_first_cell, vel_last_cell, vel_done_cycle, cycles);
    end
    frame.returned = vel_returned;
  endtask

  // Entry fields of the velocity result: the returned result in list order, or zero
  task automatic check_entry_vel(frame_c frame, int unsigned number, int unsigned index,
                                 mrs_det_msg_t message);
    mrs_vel_res_t want;
    want = '0;
    if (frame.passes) begin
      if (index < frame.returned.size()) begin
        want = frame.returned[index];
      end else begin
        fail($sformatf("frame %0d entry %0d: no result was returned for it", number, index));
      end
    end
    if ((message.vel != want) || message.vel_no_map) begin
      fail($sformatf("frame %0d entry %0d: vel %02h vel_no_map %0d, want %02h 0", number, index,
                     message.vel, message.vel_no_map, want));
    end
  endtask

  // Angle stage: collect the stream under random backpressure
  task automatic collect(frame_c frame, int unsigned number);
    int unsigned  received;
    bit           finished;
    mrs_det_msg_t message;
    repeat ($urandom_range(5)) @(posedge clk);
    @(posedge clk);
    angle.start <= 1'b1;
    angle.frame <= FRAME_W'(number);
    angle.slot  <= number[0];
    @(posedge clk);
    angle.start <= 1'b0;
    received = 0;
    finished = 1'b0;
    while (!finished) begin
      det.ready <= ($urandom_range(99) < frame.ready_pct);
      @(posedge clk);
      if (det.valid && det.ready) begin
        message = det.data;
        if (!message.is_end) begin
          if (received >= frame.length) begin
            fail($sformatf("frame %0d: extra entry %0d", number, received));
          end else if (message.det !== frame.expect_det[received]) begin
            fail($sformatf(
                 "frame %0d entry %0d: got r %0d d %0d snr %0d noise %04h, want r %0d d %0d snr %0d noise %04h",
                 number,
                 received,
                 message.det.range,
                 message.det.doppler,
                 message.det.snr,
                 message.det.noise,
                 frame.expect_det[received].range,
                 frame.expect_det[received].doppler,
                 frame.expect_det[received].snr,
                 frame.expect_det[received].noise
                 ));
          end
          if ((message.total != '0) || (message.drops != '0) || message.tone_dropped) begin
            fail($sformatf("frame %0d entry %0d: counts or tone_dropped not zero", number,
                           received));
          end
          check_entry_vel(frame, number, received, message);
          received++;
          messages_checked++;
        end else begin
          finished = 1'b1;
          if (received != frame.length) begin
            fail($sformatf("frame %0d: %0d entries, want %0d", number, received, frame.length));
          end
          if ((message.total != DET_CNT_W'(frame.total)) || (message.drops != DET_CNT_W'(frame.drops))) begin
            fail($sformatf(
                 "frame %0d: end total %0d drops %0d, want %0d %0d",
                 number,
                 message.total,
                 message.drops,
                 frame.total,
                 frame.drops
                 ));
          end
          if (message.det != '0) begin
            fail($sformatf("frame %0d: end marker carries an entry", number));
          end
          if ((message.vel != '0) || (message.vel_no_map != frame.end_no_map)) begin
            fail($sformatf("frame %0d: end marker vel %02h vel_no_map %0d, want 00 %0d", number,
                           message.vel, message.vel_no_map, frame.end_no_map));
          end
          if (message.tone_dropped != frame.tone_dropped) begin
            fail($sformatf("frame %0d: end marker tone_dropped %0d, want %0d (tone cell %0d %0d)",
                           number, message.tone_dropped, frame.tone_dropped, frame.check_range,
                           frame.check_doppler));
          end
        end
      end
    end
    det.ready <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (det.valid) begin
        fail($sformatf("frame %0d: message after the end marker", number));
      end
    end
    angle.done <= 1'b1;
    @(posedge clk);
    angle.done <= 1'b0;
    $display("[cfar] frame %0d: %0d entries, total %0d, drops %0d, tone_dropped %0d checked",
             number, received, frame.total, frame.drops, frame.tone_dropped);
  endtask

  initial begin
    string path;
    errors           = 0;
    overflow_pulses  = 0;
    done_pulses      = 0;
    messages_checked = 0;
    requests_checked = 0;
    cells_checked    = 0;
    vel_cycle        = 0;
    if (!$value$plusargs("frames=%s", path)) begin
      $fatal(1, "[cfar] +frames=<file> missing");
    end
    load(path);
    $display("[cfar] %0d frames loaded from %s", frames.size(), path);

    rst_n         = 1'b0;
    stage.start   = 1'b0;
    stage.frame   = '0;
    stage.slot    = 1'b0;
    stage.aborted = 1'b0;
    angle.start   = 1'b0;
    angle.frame   = '0;
    angle.slot    = 1'b0;
    angle.aborted = 1'b0;
    angle.done    = 1'b0;
    nci.wr        = 1'b0;
    nci.addr      = '0;
    nci.data      = '0;
    det.ready     = 1'b0;
    vel.req_ready = 1'b0;
    vel.res_valid = 1'b0;
    vel.res       = '0;
    vel.dilate_done = 1'b0;
    vel.no_map    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (!frames[0].aborted) begin
      write_map(frames[0]);
    end
    for (int f = 0; f < frames.size(); f++) begin
      $display("[cfar] frame %0d: N_r %0d ctrl %08h scale %04h aborted %0d", f, frames[f].n_range,
               frames[f].ctrl, frames[f].scale, frames[f].aborted);
      detect(frames[f], f);

      // The next map is written while this list streams out
      fork
        collect(frames[f], f);
        if ((f + 1 < frames.size()) && !frames[f+1].aborted) begin
          write_map(frames[f+1]);
        end
      join
    end

    if (errors != 0) begin
      $fatal(1, "[cfar] FAILED with %0d errors", errors);
    end
    $display("[cfar] PASSED: %0d frames, %0d entries, %0d requests and %0d dilation cells checked",
             frames.size(), messages_checked, requests_checked, cells_checked);
    $finish;
  end

endmodule
