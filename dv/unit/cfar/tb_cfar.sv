// CFAR unit testbench

module tb_cfar;
  import mrs_pkg::*;

  localparam int unsigned CELLS_MAX = N_RANGE_MAX * N_DOPPLER;
  localparam int unsigned ROW_OVERHEAD = 139;
  localparam int unsigned PIPE_SLACK = 40;
  localparam int unsigned PASSES_OVERFLOW = 8;
  localparam int unsigned WALK_SLACK = 40;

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
    logic        [15:0] grid      [];
    mrs_det_t           expect_det[];
  endclass

  logic clk;
  logic rst_n;

  mrs_cfg_if cfg ();
  mrs_stage_if stage ();
  mrs_stage_if angle ();
  mrs_nci_if nci ();
  mrs_evt_if evt ();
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
    .evt        (evt)
  );

  frame_c      frames           [$];
  int unsigned errors;
  int unsigned overflow_pulses;
  int unsigned done_pulses;
  int unsigned messages_checked;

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

  // Read frames and expected lists
  task automatic load(string path);
    int fd;
    int count;
    int code;
    int unsigned row;
    int unsigned col;
    int unsigned snr;
    logic [15:0] noise;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "[cfar] cannot open %s", path);
    end
    code = $fscanf(fd, "%d", count);
    for (int f = 0; f < count; f++) begin
      frame_c frame;
      int unsigned aborted;
      frame = new();
      code = $fscanf(
          fd,
          " frame %d %h %h %d %d %d %d %d %d",
          frame.n_range,
          frame.ctrl,
          frame.scale,
          aborted,
          frame.ready_pct,
          frame.reset_at,
          frame.length,
          frame.total,
          frame.drops
      );
      if (code != 9) begin
        $fatal(1, "[cfar] bad frame header %0d", f);
      end
      frame.aborted = (aborted != 0);
      frame.grid = new[frame.n_range * N_DOPPLER];
      for (int i = 0; i < frame.n_range * N_DOPPLER; i++) begin
        code = $fscanf(fd, "%h", frame.grid[i]);
      end
      frame.expect_det = new[frame.length];
      for (int i = 0; i < frame.length; i++) begin
        code                        = $fscanf(fd, "%d %d %d %h", row, col, snr, noise);
        frame.expect_det[i].range   = RANGE_W'(row);
        frame.expect_det[i].doppler = DOPPLER_W'(col);
        frame.expect_det[i].snr     = SNR_W'(snr);
        frame.expect_det[i].noise   = noise;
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
    cfg.ctx[slot]                  = context_cfg;
    cfg.ctx[!slot]                 = other;
  endtask

  task automatic pulse_start(int unsigned number, bit slot, bit aborted);
    @(posedge clk);
    stage.start   <= 1'b1;
    stage.frame   <= FRAME_W'(number);
    stage.slot    <= slot;
    stage.aborted <= aborted;
    @(posedge clk);
    stage.start   <= 1'b0;
    stage.aborted <= 1'b0;
  endtask

  function automatic int unsigned pass_cycles(frame_c frame);
    int unsigned reach;
    int unsigned train;
    train = int'(frame.ctrl[19:16]);
    train = (train == 0) ? 1 : (train > 8) ? 8 : train;
    reach = int'(frame.ctrl[9:8]) + train;
    return frame.n_range * (ROW_OVERHEAD + reach);
  endfunction

  // Detection stage of one frame
  task automatic detect(frame_c frame, int unsigned number);
    int unsigned cycles;
    int unsigned limit;
    int unsigned dones;
    bit          slot;
    slot = number[0];
    set_context(frame, slot);

    if (frame.reset_at != 0) begin
      pulse_start(number, slot, frame.aborted);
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
    overflow_pulses = 0;
    dones = done_pulses;
    pulse_start(number, slot, frame.aborted);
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
          if ((message.total != '0) || (message.drops != '0)) begin
            fail($sformatf("frame %0d entry %0d: counts not zero", number, received));
          end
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
    $display("[cfar] frame %0d: %0d entries, total %0d, drops %0d checked", number, received,
             frame.total, frame.drops);
  endtask

  initial begin
    string path;
    errors           = 0;
    overflow_pulses  = 0;
    done_pulses      = 0;
    messages_checked = 0;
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
    $display("[cfar] PASSED: %0d frames, %0d entries checked", frames.size(), messages_checked);
    $finish;
  end

endmodule
