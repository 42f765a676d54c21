// Velocity disambiguation unit testbench

module tb_vel;
  import mrs_pkg::*;

  localparam int RES_W = $bits(mrs_vel_res_t);
  localparam int CFG_W = $bits(mrs_cfg_t);
  localparam int FRAME_FIELDS = 28;
  localparam int ERRORS_SHOWN = 40;

  // Cycles allowed over (2K + 1) per detection for a list at full rate, and from the
  // last cell to dilate_done. The unit measured 15 and 134 (the last kept row is
  // written after the last cell), so one cycle more per detection fails by the list's
  // length.
  localparam longint PASS_LIMIT = 16;
  localparam longint DONE_LIMIT = 144;

  localparam int RESET_NONE = 0;
  localparam int RESET_REQUESTS = 1;
  localparam int RESET_CELLS = 2;
  localparam int RESET_IDLE = 3;

  localparam int DILATE_IDLE = 0;
  localparam int DILATE_CELLS = 1;
  localparam int DILATE_LAST = 2;
  localparam int DILATE_DONE = 3;

  typedef struct {
    int          number;
    bit          slot;
    bit          aborted;
    bit          enable;
    int          k_max;
    logic [15:0] rho_even;
    logic [15:0] rho_odd;
    logic [15:0] mu_even;
    logic [15:0] mu_odd;
    logic [15:0] cand;
    logic [15:0] gain;
    logic [15:0] weak_margin;
    int          rows;
    int          first;
    int          count;
    int          no_map;
    bit          rate;
    int          reset_phase;
    int          reset_at;
    int          reset_len;
    bit          after_reset;
    bit          usable;
    int          stream;
    bit          generated;
    bit          tone_add;
    int          check_range;
    int          check_doppler;
    int          check_k;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  mrs_cfg_if cfg ();
  mrs_stage_if stage ();
  mrs_vel_if vel ();

  mrs_vel u_vel (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .stage(stage),
      .vel  (vel)
  );

  // Stimulus and expected results
  string            dir;
  frame_t           frames      [$];
  int               cell_base   [$];
  mrs_vel_req_t     reqs        [$];
  logic [RES_W-1:0] expected    [$];
  string            labels      [$];
  logic [     15:0] cells       [$];
  int               req_gap;
  int               start_gap;
  bit               scramble_own;
  int               watchdog;
  longint           timeout;

  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_vel: FAIL, cannot open %s/%s", dir, name);
    return fd;
  endfunction

  task automatic load_all();
    int           fd;
    int           v     [FRAME_FIELDS];
    int           word  [4];
    int           total;
    string        line;
    frame_t       f;
    mrs_vel_req_t q;

    fd = open_file("frames.txt");
    total = 0;
    while (!$feof(
        fd
    )) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15],
              v[16],
              v[17],
              v[18],
              v[19],
              v[20],
              v[21],
              v[22],
              v[23],
              v[24],
              v[25],
              v[26],
              v[27]
          ) == FRAME_FIELDS) begin
        f.number      = v[0];
        f.slot        = v[1][0];
        f.aborted     = v[2][0];
        f.enable      = v[3][0];
        f.k_max       = v[4];
        f.rho_even    = v[5][15:0];
        f.rho_odd     = v[6][15:0];
        f.mu_even     = v[7][15:0];
        f.mu_odd      = v[8][15:0];
        f.cand        = v[9][15:0];
        f.gain        = v[10][15:0];
        f.weak_margin = v[11][15:0];
        f.rows        = v[12];
        f.first       = v[13];
        f.count       = v[14];
        f.no_map      = v[15];
        f.rate        = v[16][0];
        f.reset_phase = v[17];
        f.reset_at    = v[18];
        f.reset_len   = v[19];
        f.after_reset = v[20][0];
        f.usable        = v[21][0];
        f.stream        = v[22];
        f.generated     = v[23][0];
        f.tone_add      = v[24][0];
        f.check_range   = v[25];
        f.check_doppler = v[26];
        f.check_k       = v[27];
        frames.push_back(f);
        cell_base.push_back(total);
        if (f.enable && !f.aborted && !f.generated) total += f.rows * N_DOPPLER;
      end
    end
    $fclose(fd);

    fd = open_file("req.txt");
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h %h %h %h", word[0], word[1], word[2], word[3]) == 4) begin
        q.range   = word[0][RANGE_W-1:0];
        q.doppler = word[1][DOPPLER_W-1:0];
        q.noise   = word[2][NCI_W-1:0];
        q.entry   = word[3][NCI_W-1:0];
        reqs.push_back(q);
      end
    end
    $fclose(fd);

    fd = open_file("exp.txt");
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", word[0]) == 1) expected.push_back(word[0][RES_W-1:0]);
    end
    $fclose(fd);

    fd = open_file("cases.txt");
    while ($fgets(line, fd) > 0) labels.push_back(line.substr(0, line.len() - 2));
    $fclose(fd);

    fd = open_file("cells.txt");
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", word[0]) == 1) cells.push_back(word[0][15:0]);
    end
    $fclose(fd);

    if (reqs.size() != expected.size() || labels.size() != expected.size() ||
        cells.size() != total || frames.size() == 0) begin
      $fatal(1, "tb_vel: FAIL, %0d frames, %0d requests, %0d results, %0d labels and %0d cells do not agree",
             frames.size(), reqs.size(), expected.size(), labels.size(), cells.size());
    end
  endtask

  // Checker state, set by the driver at each stage start
  frame_t cur;
  int     cur_index;
  int     n_acc;
  int     n_res;
  int     n_checked;
  int     errors;
  longint cycles;
  longint last_progress;
  bit     nomap_armed;
  bit     nomap_reported;
  int     dilate_state;
  longint last_cell_cycle;
  longint first_valid_cycle;
  longint last_res_cycle;
  longint done_worst;
  longint pass_worst;
  int     dilate_count;
  int     rate_count;

  task automatic note_error(input string what);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("tb_vel: ERROR %s", what);
  endtask

  function automatic string fields(input logic [RES_W-1:0] word);
    mrs_vel_res_t r;
    r = word;
    return $sformatf(
        "k %0d resolved %0d weak %0d", int'($signed(r.k)), r.resolved, r.weak_rival
    );
  endfunction

  function automatic string stimulus(input int index);
    mrs_vel_req_t q;
    logic [15:0]  rho;
    logic [15:0]  mu;
    int           ds;
    q   = reqs[index];
    rho = cur.stream[0] ? cur.rho_odd : cur.rho_even;
    mu  = cur.stream[0] ? cur.mu_odd : cur.mu_even;
    ds  = q.doppler < 64 ? int'(q.doppler) : int'(q.doppler) - 128;
    return $sformatf(
        "frame %0d (stream %0d) slot %0d N_r %0d, K %0d rho %04x mu %04x C %04x G %04x W %04x, %s; request %0d [%s]: r %0d d %0d (d_s %0d) N %04x P0 %04x",
        cur.number,
        cur.stream,
        cur.slot,
        cur.rows,
        cur.k_max,
        rho,
        mu,
        cur.cand,
        cur.gain,
        cur.weak_margin,
        cur.usable ? "map of the frame before" : "no usable map",
        index - cur.first,
        labels[index],
        q.range,
        q.doppler,
        ds,
        q.noise,
        q.entry
    );
  endfunction

  // Link checks: results in request order, dilate_done once after the last cell, no_map
  always @(posedge clk) begin
    if (rst_n) begin
      if (vel.dilate_done) begin
        case (dilate_state)
          DILATE_LAST: begin
            dilate_state = DILATE_DONE;
            dilate_count++;
            if (cycles - last_cell_cycle > done_worst) done_worst = cycles - last_cell_cycle;
            if (cycles - last_cell_cycle > DONE_LIMIT) begin
              note_error($sformatf(
                         "frame %0d: dilate_done %0d cycles after the last cell, limit %0d",
                         cur.number,
                         cycles - last_cell_cycle,
                         DONE_LIMIT
                         ));
            end
          end
          DILATE_CELLS:
          note_error($sformatf(
                     "frame %0d: dilate_done before the last cell, cycle %0d", cur.number, cycles));
          DILATE_DONE:
          note_error($sformatf(
                     "frame %0d: dilate_done a second time, cycle %0d", cur.number, cycles));
          default:
          note_error($sformatf(
                     "frame %0d: dilate_done without a dilation pass, cycle %0d", cur.number, cycles
                     ));
        endcase
        last_progress = cycles;
      end

      if (vel.cell_valid) begin
        if (dilate_state == DILATE_IDLE) dilate_state = DILATE_CELLS;
        if (vel.cell_data.last) begin
          dilate_state    = DILATE_LAST;
          last_cell_cycle = cycles;
        end
        last_progress = cycles;
      end

      if (vel.req_valid && first_valid_cycle < 0) first_valid_cycle = cycles;
      if (vel.req_valid && vel.req_ready) begin
        n_acc++;
        last_progress = cycles;
      end

      if (vel.res_valid) begin
        if (n_res >= n_acc) begin
          note_error($sformatf(
                     "frame %0d: result %s without a request, cycle %0d",
                     cur.number,
                     fields(
                         vel.res
                     ),
                     cycles
                     ));
        end else begin
          if (vel.res !== expected[cur.first+n_res]) begin
            note_error($sformatf(
                       "%s; expected %s, observed %s",
                       stimulus(
                           cur.first + n_res
                       ),
                       fields(
                           expected[cur.first+n_res]
                       ),
                       fields(
                           vel.res
                       )
                       ));
          end
          n_res++;
          n_checked++;
          last_res_cycle = cycles;
        end
        last_progress = cycles;
      end

      if (nomap_armed && cur.no_map >= 0 && vel.no_map !== 1'(cur.no_map) && !nomap_reported) begin
        nomap_reported = 1'b1;
        note_error($sformatf(
                   "frame %0d (aborted %0d, first after a reset %0d): no_map %0d, expected %0d, cycle %0d",
                   cur.number,
                   cur.aborted,
                   cur.after_reset,
                   vel.no_map,
                   cur.no_map,
                   cycles
                   ));
      end
    end
  end

  // Cycle count and watchdogs
  always @(negedge clk) begin
    cycles++;
    if (cycles - last_progress > watchdog) begin
      $fatal(1, "tb_vel: FAIL, no progress for %0d cycles at cycle %0d in frame %0d (index %0d), %0d of %0d requests taken, %0d results",
             watchdog, cycles, cur.number, cur_index, n_acc, cur.count, n_res);
    end
    if (cycles > timeout) $fatal(1, "tb_vel: FAIL, timeout after %0d cycles", cycles);
  end

  // Contexts: the frame's own, and random ones for the other slot
  function automatic mrs_cfg_t random_context();
    logic [CFG_W-1:0] bits;
    for (int i = 0; i < CFG_W; i += 32) bits[i+:32] = $urandom();
    return mrs_cfg_t'(bits);
  endfunction

  function automatic mrs_cfg_t frame_context(input frame_t f);
    mrs_cfg_t ctx;
    ctx              = random_context();
    ctx.vel          = f.enable;
    ctx.vel_k        = VEL_K_W'(f.k_max);
    ctx.vel_rho_even = f.rho_even;
    ctx.vel_rho_odd  = f.rho_odd;
    ctx.vel_mu_even  = f.mu_even;
    ctx.vel_mu_odd   = f.mu_odd;
    ctx.vel_cand     = f.cand;
    ctx.vel_gain     = f.gain;
    ctx.vel_weak     = f.weak_margin;
    ctx.n_range      = 9'(f.rows);
    if (f.enable) ctx.ddm = 1'b0;
    ctx.stream_count  = FRAME_W'(f.stream);
    ctx.generated     = f.generated;
    ctx.tone_add      = f.tone_add;
    ctx.check_range   = RANGE_W'(f.check_range);
    ctx.check_doppler = DOPPLER_W'(f.check_doppler);
    ctx.check_k       = VEL_KS_W'(f.check_k);
    return ctx;
  endfunction

  function automatic mrs_vel_req_t junk_request();
    logic [$bits(mrs_vel_req_t)-1:0] bits;
    bits = {$urandom(), $urandom()};
    return mrs_vel_req_t'(bits);
  endfunction

  function automatic mrs_vel_cell_t junk_cell();
    logic [$bits(mrs_vel_cell_t)-1:0] bits;
    bits = {$urandom(), $urandom()};
    return mrs_vel_cell_t'(bits);
  endfunction

  function automatic int gap(input int limit);
    return limit > 0 ? int'($urandom_range(0, limit)) : 0;
  endfunction

  bit interrupted;

  // Hold the block in reset; the next frame releases it with its stage start
  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    vel.req_valid  <= 1'b0;
    vel.cell_valid <= 1'b0;
    stage.start    <= 1'b0;
    stage.done     <= 1'b0;
    nomap_armed = 1'b0;
    interrupted = 1'b1;
    $display("tb_vel: reset for %0d cycles at cycle %0d, frame %0d, %0d requests taken, %0d results",
             length, cycles, cur.number, n_acc, n_res);
    repeat (length) @(negedge clk);
  endtask

  // Send the list, waiting on the checker's count of taken requests
  task automatic send_requests(input frame_t f);
    for (int i = 0; i < f.count; i++) begin
      if (!f.rate) begin
        while ($urandom_range(0, 99) < req_gap) begin
          vel.req_valid <= 1'b0;
          vel.req       <= junk_request();
          @(negedge clk);
        end
      end
      vel.req_valid <= 1'b1;
      vel.req       <= reqs[f.first+i];
      @(negedge clk);
      while (n_acc <= i) @(negedge clk);
      if (f.reset_phase == RESET_REQUESTS && i == f.reset_at) begin
        apply_reset(f.reset_len);
        return;
      end
    end
    vel.req_valid <= 1'b0;
    vel.req       <= junk_request();
  endtask

  // Stream the frame's map, one cell per cycle
  task automatic send_cells(input frame_t f, input int base);
    mrs_vel_cell_t item;
    for (int c = 0; c < f.rows * N_DOPPLER; c++) begin
      item.range   = RANGE_W'(c / N_DOPPLER);
      item.doppler = DOPPLER_W'(c % N_DOPPLER);
      item.value   = cells[base+c];
      item.last    = c == f.rows * N_DOPPLER - 1;
      vel.cell_valid <= 1'b1;
      vel.cell_data  <= item;
      @(negedge clk);
      if (f.reset_phase == RESET_CELLS && c == f.reset_at) begin
        apply_reset(f.reset_len);
        return;
      end
    end
    vel.cell_valid <= 1'b0;
    vel.cell_data  <= junk_cell();
  endtask

  // Cycles of a list sent back to back, from its first valid request to its last result
  task automatic check_rate(input frame_t f);
    longint span;
    longint extra;
    span  = last_res_cycle - first_valid_cycle + 1;
    extra = span - longint'(f.count) * (2 * f.k_max + 1);
    rate_count++;
    if (extra > pass_worst) pass_worst = extra;
    $display("tb_vel: frame %0d, %0d detections at K %0d back to back in %0d cycles, %0d over %0d per detection",
             f.number, f.count, f.k_max, span, extra, 2 * f.k_max + 1);
    if (extra > PASS_LIMIT) begin
      note_error($sformatf(
                 "frame %0d: %0d detections at K %0d took %0d cycles, %0d over (2K + 1) each, limit %0d",
                 f.number,
                 f.count,
                 f.k_max,
                 span,
                 extra,
                 PASS_LIMIT
                 ));
    end
  endtask

  // One detection stage as the CFAR side runs it
  task automatic run_frame(input int index);
    frame_t f;
    string  mode;
    string  map;
    f = frames[index];
    interrupted = 1'b0;
    if (!f.after_reset) repeat (gap(start_gap)) @(negedge clk);

    // Start the stage, releasing the reset in the same cycle after one
    cfg.ctx[f.slot]  <= frame_context(f);
    cfg.ctx[!f.slot] <= random_context();
    stage.start      <= 1'b1;
    stage.frame      <= FRAME_W'(f.number);
    stage.slot       <= f.slot;
    stage.aborted    <= f.aborted;
    cur               = f;
    cur_index         = index;
    n_acc             = 0;
    n_res             = 0;
    nomap_armed       = 1'b0;
    nomap_reported    = 1'b0;
    dilate_state      = DILATE_IDLE;
    first_valid_cycle = -1;
    last_progress     = cycles;
    if (f.after_reset) rst_n = 1'b1;
    mode = f.aborted ? "aborted" : "on";
    if (!f.enable) mode = f.aborted ? "off and aborted" : "off";
    if (f.generated) mode = {"generated, ", mode};
    else if (f.tone_add) mode = {"tone added, ", mode};
    map  = f.usable ? "map usable" : "no map";
    if (!f.enable) map = "no_map unchecked";
    if (f.after_reset) map = {map, ", first cycle after a reset"};
    $display("tb_vel: frame %0d (index %0d, stream %0d) slot %0d at cycle %0d: %s, K %0d, N_r %0d, %0d requests, %s",
             f.number, index, f.stream, f.slot, cycles, mode, f.k_max, f.rows, f.count, map);
    @(negedge clk);
    stage.start   <= 1'b0;
    stage.frame   <= FRAME_W'($urandom());
    stage.slot    <= 1'($urandom());
    stage.aborted <= 1'($urandom());
    nomap_armed = 1'b1;
    if (scramble_own) cfg.ctx[f.slot] <= random_context();

    // Disambiguation pass, then the dilation pass after the last result. A
    // generated frame has no dilation pass.
    if (f.enable && !f.aborted) begin
      repeat (gap(start_gap)) @(negedge clk);
      send_requests(f);
      if (interrupted) return;
      while (n_res < f.count) @(negedge clk);
      if (f.rate) check_rate(f);
      repeat (gap(start_gap)) @(negedge clk);
    end
    if (f.enable && !f.aborted && !f.generated) begin
      cfg.ctx[!f.slot] <= random_context();
      send_cells(f, cell_base[index]);
      if (interrupted) return;
      while (dilate_state != DILATE_DONE) @(negedge clk);
    end else begin
      repeat (gap(30)) @(negedge clk);
    end

    stage.done <= 1'b1;
    @(negedge clk);
    stage.done <= 1'b0;
    if (f.reset_phase == RESET_IDLE) begin
      repeat (gap(5)) @(negedge clk);
      apply_reset(f.reset_len);
    end
  endtask

  initial begin
    errors        = 0;
    cycles        = 0;
    last_progress = 0;
    n_checked     = 0;
    done_worst    = 0;
    pass_worst    = -1000;
    dilate_count  = 0;
    rate_count    = 0;
    dilate_state  = DILATE_IDLE;
    nomap_armed   = 1'b0;
    cur_index     = -1;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("req_gap=%d", req_gap)) req_gap = 0;
    if (!$value$plusargs("start_gap=%d", start_gap)) start_gap = 0;
    if (!$value$plusargs("scramble_own=%d", scramble_own)) scramble_own = 1'b0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 5000;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 4_000_000;
    load_all();
    $display("tb_vel: %0d frames, %0d requests and %0d map cells from %s, request gaps %0d%%, start gaps up to %0d, own context %s after the start",
             frames.size(), reqs.size(), cells.size(), dir, req_gap, start_gap,
             scramble_own ? "scrambled" : "held");

    // Drive every input before the first reset
    rst_n               = 1'b0;
    stage.start         = 1'b0;
    stage.frame         = '0;
    stage.slot          = 1'b0;
    stage.aborted       = 1'b0;
    stage.done          = 1'b0;
    vel.req_valid       = 1'b0;
    vel.req             = junk_request();
    vel.cell_valid      = 1'b0;
    vel.cell_data       = junk_cell();
    cfg.ctx[0]          = random_context();
    cfg.ctx[1]          = random_context();
    cfg.fstat[0]        = '0;
    cfg.fstat[1]        = '0;
    cfg.configured      = 1'b1;
    cfg.rc_owner[0]     = mrs_owner_e'(0);
    cfg.rc_owner[1]     = mrs_owner_e'(0);
    cfg.dc_owner[0]     = mrs_owner_e'(0);
    cfg.dc_owner[1]     = mrs_owner_e'(0);
    cfg.ring_base       = '0;
    cfg.ring_size_log   = '0;
    cfg.ring_tail       = '0;
    cfg.coal_count      = '0;
    cfg.coal_timeout    = '0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    foreach (frames[n]) run_frame(n);

    // Quiet tail: nothing may follow the last frame
    nomap_armed = 1'b0;
    repeat (300) @(negedge clk);
    last_progress = cycles;

    $display("tb_vel: %0d of %0d results checked, %0d dilation passes, %0d cycles, %0d errors",
             n_checked, expected.size(), dilate_count, cycles, errors);
    $display("tb_vel: dilate_done at most %0d cycles after the last cell (limit %0d)", done_worst,
             DONE_LIMIT);
    if (rate_count > 0) begin
      $display("tb_vel: lists at full rate at most %0d cycles over (2K + 1) per detection (limit %0d)",
               pass_worst, PASS_LIMIT);
    end else begin
      note_error("no list was measured at full rate");
    end
    if (dilate_count == 0) note_error("no dilation pass completed");
    if (errors != 0) $fatal(1, "tb_vel: FAIL, %0d errors", errors);
    $display("tb_vel: PASS");
    $finish;
  end

endmodule
