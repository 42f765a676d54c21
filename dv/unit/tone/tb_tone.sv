// Tone generator unit testbench

module tb_tone;
  import mrs_pkg::*;

  localparam int CFG_W = $bits(mrs_cfg_t);
  localparam int ERRORS_SHOWN = 40;
  localparam int GEN_IDLE_LIMIT = 2000;
  localparam int SCRAMBLE_EVERY = 37;

  typedef struct {
    int loop;
    int tx;
    int rx;
    int beat;
    bit first;
    bit last;
    int sums[4];
  } beat_t;

  typedef struct {
    int base;
    int total;
    int slot;
  } frame_t;

  typedef struct {
    longint at;
    int     index;
  } pending_t;

  typedef struct {
    logic [TBL_ID_W-1:0]    id;
    logic                   set;
    logic [TBL_INDEX_W-1:0] index;
    logic [31:0]            data;
  } write_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_tone_if tone ();

  mrs_tone u_tone (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tbl  (tbl),
      .tone (tone)
  );

  // Stimulus and expected sums
  string      dir;
  string      ops               [$];
  beat_t      beats             [$];
  frame_t     frames            [$];
  string      labels            [$];
  write_t     writes            [$];
  int         write_pct;
  int         errors;
  longint     edges;

  // Request monitor state
  pending_t   inflight          [$];
  int         req_index;
  int         sums_checked;
  int         requests_sent;
  int         requests_lost;

  // Generated-frame monitor state
  bit         gen_active;
  int         gen_frame;
  int         gen_accepted;
  int         gen_lag;
  longint     gen_last_edge;
  longint     gen_first_edge;
  longint     gen_start_edge;
  bit         gen_held;
  mrs_tuser_t gen_held_user;
  logic       gen_held_last;
  longint     due_edge          [$];
  int         due_index         [$];
  int         gen_beats_checked;

  // Scrambling of the other slot's context
  bit         scramble;
  int         scramble_slot;
  longint     scramble_from;

  task automatic note_error(input string what);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("tb_tone: ERROR edge %0d: %s", edges, what);
  endtask

  function automatic string beat_text(input int index);
    beat_t b;
    b = beats[index];
    return $sformatf(
        "loop %0d slot %0d rx %0d beat %0d first %0d", b.loop, b.tx, b.rx, b.beat, b.first
    );
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic string frame_text(input int frame);
    return $sformatf("frame %0d (%s)", frame, labels[frame]);
  endfunction

  function automatic int frame_of(input int index);
    foreach (frames[f]) begin
      if (index >= frames[f].base && index < frames[f].base + frames[f].total) return f;
    end
    return -1;
  endfunction

  function automatic string request_text(input int index);
    return {frame_text(frame_of(index)), ", ", beat_text(index)};
  endfunction

  function automatic string gen_text();
    return $sformatf("generated beat %0d of %s", gen_accepted, frame_text(gen_frame));
  endfunction

  // Read the files of the case generator
  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_tone: FAIL, cannot open %s/%s", dir, name);
    return fd;
  endfunction

  task automatic load_all();
    int     fd;
    string  line;
    beat_t  b;
    frame_t f;
    int     v    [10];

    fd = open_file("ops.txt");
    while ($fgets(line, fd) > 0) ops.push_back(line);
    $fclose(fd);

    fd = open_file("labels.txt");
    while ($fgets(line, fd) > 0) labels.push_back(line.substr(0, line.len() - 2));
    $fclose(fd);

    fd = open_file("frames.txt");
    while ($fscanf(fd, "%d %d %d", f.base, f.total, f.slot) == 3) frames.push_back(f);
    $fclose(fd);

    fd = open_file("beats.txt");
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        v[0],
        v[1],
        v[2],
        v[3],
        v[4],
        v[5],
        v[6],
        v[7],
        v[8],
        v[9]
    ) == 10) begin
      b.loop  = v[0];
      b.tx    = v[1];
      b.rx    = v[2];
      b.beat  = v[3];
      b.first = v[4][0];
      b.last  = v[5][0];
      for (int j = 0; j < 4; j++) b.sums[j] = v[6+j];
      beats.push_back(b);
    end
    $fclose(fd);

    if (frames.size() != labels.size() || frames.size() == 0 || ops.size() == 0 ||
        frames[$].base + frames[$].total != beats.size()) begin
      $fatal(1, "tb_tone: FAIL, %0d frames, %0d labels, %0d beats and %0d operations do not agree",
             frames.size(), labels.size(), beats.size(), ops.size());
    end
  endtask

  // Context of a slot with its unrelated fields random
  task automatic randomize_context(input int slot);
    logic [CFG_W-1:0] bits;
    for (int k = 0; k < CFG_W; k++) bits[k] = 1'($urandom);
    cfg.ctx[slot] = mrs_cfg_t'(bits);
  endtask

  task automatic scramble_tone_fields(input int slot);
    cfg.ctx[slot].n_tx = 4'($urandom_range(12, 1));
    cfg.ctx[slot].n_loop = 8'($urandom_range(128, 1));
    cfg.ctx[slot].n_samp = 9'(2 * $urandom_range(128, 1));
    cfg.ctx[slot].table_set = 1'($urandom);
    cfg.ctx[slot].tone_alpha = TONE_PHASE_W'($urandom);
    cfg.ctx[slot].tone_beta = TONE_PHASE_W'($urandom);
    cfg.ctx[slot].tone_noise = TONE_NOISE_W'($urandom_range(TONE_NOISE_MAX));
    cfg.ctx[slot].tone_seed = $urandom;
    cfg.ctx[slot].tone_add = 1'($urandom);
    cfg.ctx[slot].generated = 1'($urandom);
  endtask

  // Change the other slot's context once the sums of its last frame are back,
  // as the next admission would
  always @(negedge clk) begin
    if (scramble && edges > scramble_from && ($urandom_range(SCRAMBLE_EVERY - 1) == 0)) begin
      scramble_tone_fields(scramble_slot);
    end
  end

  // Table writes, one per cycle at most, in the order given
  always @(negedge clk) begin
    if (writes.size() != 0 && chance(write_pct)) begin
      write_t w;
      w = writes.pop_front();
      tbl.wr <= 1'b1;
      tbl.id <= w.id;
      tbl.set <= w.set;
      tbl.index <= w.index;
      tbl.data <= w.data;
    end else begin
      tbl.wr <= 1'b0;
      tbl.id <= 4'($urandom);
      tbl.set <= 1'($urandom);
      tbl.index <= 16'($urandom);
      tbl.data <= $urandom;
    end
  end

  // Sums: every request comes back exactly TONE_LATENCY edges later
  mrs_tone_pair_t sum_pair;

  assign sum_pair = tone.sum;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (!rst_n) begin
      requests_lost += inflight.size();
      inflight.delete();
    end else begin
      if (inflight.size() != 0 && inflight[0].at == edges - TONE_LATENCY) begin
        pending_t p;
        beat_t    b;
        int       got   [4];
        string    where;
        p = inflight.pop_front();
        b = beats[p.index];
        got[0] = int'(sum_pair[0].i);
        got[1] = int'(sum_pair[0].q);
        got[2] = int'(sum_pair[1].i);
        got[3] = int'(sum_pair[1].q);
        where = request_text(p.index);
        if (!tone.sum_valid) begin
          note_error($sformatf("no sums %0d edges after the request of %s", TONE_LATENCY, where));
        end else if (got != b.sums) begin
          note_error($sformatf(
                     "%s: sums (%0d, %0d) (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
                     where,
                     got[0],
                     got[1],
                     got[2],
                     got[3],
                     b.sums[0],
                     b.sums[1],
                     b.sums[2],
                     b.sums[3]
                     ));
        end
        sums_checked++;
      end else if (tone.sum_valid) begin
        note_error("sums without a request TONE_LATENCY edges before");
      end
      if (tone.req_valid) begin
        inflight.push_back('{edges, req_index});
        requests_sent++;
      end
    end
  end

  // Generated beats: order, TUSER, TLAST, count, and held under back-pressure
  always @(posedge clk) begin
    if (!rst_n) begin
      gen_active = 1'b0;
      gen_held   = 1'b0;
      due_edge.delete();
      due_index.delete();
    end else begin
      if (gen_held && (!tone.gen_valid || tone.gen_user != gen_held_user ||
                       tone.gen_last != gen_held_last)) begin
        note_error({gen_text(), " withdrawn or changed under back-pressure"});
      end
      gen_held = tone.gen_valid && !tone.gen_ready;
      gen_held_user = tone.gen_user;
      gen_held_last = tone.gen_last;

      if (tone.gen_valid && !gen_active) begin
        note_error("generated beat outside a generated frame");
      end else if (tone.gen_valid && tone.gen_ready) begin
        frame_t     f;
        beat_t      b;
        mrs_tuser_t want;
        string      expected;
        f = frames[gen_frame];
        b = beats[f.base+gen_accepted];
        expected = beat_text(f.base + gen_accepted);
        want.frame_start = b.first;
        want.loop = LOOP_W'(b.loop);
        want.tx = TX_W'(b.tx);
        want.rx = RX_W'(b.rx);
        if (tone.gen_user != want || tone.gen_last != b.last) begin
          note_error($sformatf(
                     "%s: frame start %0d loop %0d slot %0d rx %0d last %0d, expected %s last %0d",
                     gen_text(),
                     tone.gen_user.frame_start,
                     tone.gen_user.loop,
                     tone.gen_user.tx,
                     tone.gen_user.rx,
                     tone.gen_last,
                     expected,
                     b.last
                     ));
        end
        if (gen_accepted == 0) gen_first_edge = edges;
        gen_last_edge = edges;
        due_edge.push_back(edges + gen_lag);
        due_index.push_back(f.base + gen_accepted);
        gen_accepted++;
        gen_beats_checked++;
        if (gen_accepted == f.total) gen_active = 1'b0;
      end
    end
  end

  // Driver helpers: inputs change on the falling edge
  task automatic quiet();
    tone.req_valid = 1'b0;
    tone.req = mrs_tone_req_t'($bits(mrs_tone_req_t)'($urandom));
    tone.gen_start = 1'b0;
    tone.gen_slot = 1'($urandom);
  endtask

  task automatic drive_request(input int index, input int slot);
    beat_t b;
    b              = beats[index];
    tone.req_valid = 1'b1;
    tone.req.slot  = 1'(slot);
    tone.req.loop  = LOOP_W'(b.loop);
    tone.req.tx    = TX_W'(b.tx);
    tone.req.rx    = RX_W'(b.rx);
    tone.req.beat  = TONE_BEAT_W'(b.beat);
    tone.req.first = b.first;
    req_index      = index;
  endtask

  task automatic do_reset(input int cycles);
    quiet();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Requests of a frame with the tone on from the stream
  task automatic run_add(input int frame, input int slot, input int count, input int gap);
    frame_t f;
    f = frames[frame];
    for (int k = 0; k < count; k++) begin
      while (chance(
          gap
      )) begin
        quiet();
        @(negedge clk);
      end
      drive_request(f.base + k, slot);
      @(negedge clk);
    end
    quiet();
  endtask

  // A generated frame, each accepted beat requested lag edges later as ingest does
  task automatic run_gen(input int frame, input int slot, input int count, input int ready,
                         input int lag, input int reset_cycles);
    frame_t f;
    string  label;
    f = frames[frame];
    label = frame_text(frame);
    gen_frame = frame;
    gen_accepted = 0;
    gen_lag = lag;
    gen_active = 1'b1;
    gen_start_edge = edges;
    tone.gen_start = 1'b1;
    tone.gen_slot = 1'(slot);
    tone.gen_ready = chance(ready);
    @(negedge clk);
    tone.gen_start = 1'b0;
    forever begin
      if (reset_cycles != 0 && gen_accepted >= count) break;
      if (gen_accepted == f.total && due_edge.size() == 0) break;
      quiet();
      if (due_edge.size() != 0 && due_edge[0] == edges) begin
        void'(due_edge.pop_front());
        drive_request(due_index.pop_front(), slot);
      end
      tone.gen_ready = chance(ready);
      if (edges - (gen_accepted == 0 ? gen_start_edge : gen_last_edge) > GEN_IDLE_LIMIT) begin
        note_error($sformatf(
                   "%s: no generated beat for %0d cycles after beat %0d of %0d",
                   label,
                   GEN_IDLE_LIMIT,
                   gen_accepted,
                   f.total
                   ));
        gen_active = 1'b0;
        due_edge.delete();
        due_index.delete();
        break;
      end
      @(negedge clk);
    end
    quiet();
    tone.gen_ready = 1'b0;
    if (reset_cycles != 0) begin
      $display("tb_tone: reset for %0d cycles after %0d of %0d generated beats", reset_cycles,
               gen_accepted, f.total);
      do_reset(reset_cycles);
    end else if (ready == 100) begin
      $display("tb_tone: %0d generated beats in %0d cycles, first %0d cycles after gen_start",
               f.total, gen_last_edge - gen_first_edge + 1, gen_first_edge - gen_start_edge);
      if (gen_last_edge - gen_first_edge + 1 > 2 * f.total) begin
        note_error({label, ": generated beats slower than one every two cycles"});
      end
    end
  endtask

  // Operations
  task automatic run_ops();
    string kind;
    string note;
    int    a[8];
    foreach (ops[n]) begin
      kind = ops[n].substr(0, 0);
      case (kind)
        "W": begin
          write_t w;

          // Wait for the sums in flight, because a set is never written while a frame uses it
          while (inflight.size() != 0) @(negedge clk);
          void'($sscanf(ops[n], "W %d %d %d %h", a[0], a[1], a[2], a[3]));
          w.id = TBL_ID_W'(a[0]);
          w.set = a[1][0];
          w.index = TBL_INDEX_W'(a[2]);
          w.data = a[3];
          writes.push_back(w);
        end
        "D": begin
          while (writes.size() != 0) @(negedge clk);
          @(negedge clk);
        end
        "C": begin
          int slot;
          void'($sscanf(
              ops[n],
              "C %d %d %d %d %d %h %h %d %h",
              slot,
              a[0],
              a[1],
              a[2],
              a[3],
              a[4],
              a[5],
              a[6],
              a[7]
          ));
          cfg.ctx[slot].n_tx = 4'(a[0]);
          cfg.ctx[slot].n_loop = 8'(a[1]);
          cfg.ctx[slot].n_samp = 9'(a[2]);
          cfg.ctx[slot].table_set = a[3][0];
          cfg.ctx[slot].tone_alpha = TONE_PHASE_W'(a[4]);
          cfg.ctx[slot].tone_beta = TONE_PHASE_W'(a[5]);
          cfg.ctx[slot].tone_noise = TONE_NOISE_W'(a[6]);
          cfg.ctx[slot].tone_seed = a[7];
        end
        "A": begin
          void'($sscanf(ops[n], "A %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4]));
          note = "";
          if (a[4] != 0) note = ", other slot scrambled";
          $display("tb_tone: %s, slot %0d, %0d of %0d requests, %0d%% gaps%s", frame_text(a[0]),
                   a[1], a[2], frames[a[0]].total, a[3], note);
          scramble_slot = 1 - a[1];
          scramble_from = edges + TONE_LATENCY;
          scramble = a[4][0];
          run_add(a[0], a[1], a[2], a[3]);
          scramble = 1'b0;
        end
        "G": begin
          void'($sscanf(
              ops[n], "G %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5], a[6]
          ));
          note = "";
          if (a[5] != 0) note = $sformatf(", reset after %0d beats", a[2]);
          if (a[6] != 0) note = {note, ", other slot scrambled"};
          $display("tb_tone: %s generated, slot %0d, %0d beats, ready %0d%%, lag %0d%s",
                   frame_text(a[0]), a[1], frames[a[0]].total, a[3], a[4], note);
          scramble_slot = 1 - a[1];
          scramble_from = edges + TONE_LATENCY;
          scramble = a[6][0];
          run_gen(a[0], a[1], a[2], a[3], a[4], a[5]);
          scramble = 1'b0;
        end
        "R": begin
          void'($sscanf(ops[n], "R %d", a[0]));
          $display("tb_tone: reset for %0d cycles", a[0]);
          do_reset(a[0]);
        end
        "I": begin
          void'($sscanf(ops[n], "I %d", a[0]));
          repeat (a[0]) @(negedge clk);
        end
        "E": begin
          repeat (TONE_LATENCY + 8) @(negedge clk);
        end
        default: $fatal(1, "tb_tone: FAIL, bad operation %s", ops[n]);
      endcase
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_tone: FAIL, no +dir");
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 100;
    load_all();
    $display("tb_tone: %0d frames, %0d beats, %0d operations", frames.size(), beats.size(),
             ops.size());

    errors = 0;
    edges = 0;
    sums_checked = 0;
    requests_sent = 0;
    requests_lost = 0;
    gen_beats_checked = 0;
    gen_active = 1'b0;
    gen_held = 1'b0;
    scramble = 1'b0;
    randomize_context(0);
    randomize_context(1);
    cfg.configured = 1'b1;
    tone.gen_ready = 1'b0;
    quiet();

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_ops();

    if (inflight.size() != 0) note_error($sformatf("%0d requests never answered", inflight.size()));
    $display(
        "tb_tone: %0d requests, %0d sums checked, %0d lost in resets, %0d generated beats checked",
        requests_sent, sums_checked, requests_lost, gen_beats_checked);
    if (sums_checked == 0 || gen_beats_checked == 0 ||
        sums_checked + requests_lost != requests_sent) begin
      note_error("the run checked too little");
    end
    if (errors != 0) $fatal(1, "tb_tone: FAIL, %0d errors", errors);
    $display("tb_tone: PASS");
    $finish;
  end

  // Overall time limit
  initial begin
    int limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 2_000_000;
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_tone: FAIL, time limit");
  end

endmodule
