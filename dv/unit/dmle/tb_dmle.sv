// Elevation DML unit testbench

module tb_dmle;
  import mrs_pkg::*;

  localparam int unsigned WORD_W = 71;
  localparam int unsigned RES_W = $bits(mrs_dmle_res_t);
  localparam int unsigned RATE_LIMIT = 256;
  localparam int unsigned ERRORS_SHOWN = 40;

  typedef struct {
    bit          enable;
    logic [3:0]  len;
    logic [15:0] tau1;
    logic [15:0] tau_noise;
    logic [15:0] tau2;
    int          dir_table;
    int          pair_table;
    bit          measure;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if angle_stage ();

  mrs_hs_if #(
      .W($bits(mrs_elem_t))
  ) elem (
      .clk  (clk),
      .rst_n(rst_n)
  );
  mrs_hs_if #(
      .W(RES_W)
  ) res (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mrs_dmle u_dmle (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .tbl        (tbl),
      .angle_stage(angle_stage),
      .elem       (elem),
      .res        (res)
  );

  // Stimulus and expected results
  string               dir;
  logic   [WORD_W-1:0] elems       [$];
  logic   [ RES_W-1:0] expected    [$];
  string               labels      [$];
  frame_t              frames      [$];
  int                  elem_gap;
  int                  res_stall;
  int                  reset_after;
  int                  watchdog;
  longint              timeout;

  task automatic read_words(input string name, ref logic [WORD_W-1:0] words[$]);
    int                fd;
    logic [WORD_W-1:0] word;
    words.delete();
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_dmle: cannot open %s/%s", dir, name);
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
  endtask

  task automatic load_all();
    logic   [WORD_W-1:0] words     [$];
    int                  fd;
    string               line;
    frame_t              f;
    int                  enable;
    int                  len;
    int                  tau1;
    int                  tau_noise;
    int                  tau2;
    int                  measure;

    read_words("elem.txt", elems);
    read_words("exp.txt", words);
    foreach (words[n]) expected.push_back(RES_W'(words[n]));

    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_dmle: cannot open %s/cases.txt", dir);
    while ($fgets(line, fd) > 0) labels.push_back(line.substr(0, line.len() - 2));
    $fclose(fd);

    fd = $fopen({dir, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_dmle: cannot open %s/frames.txt", dir);
    while (!$feof(
        fd
    )) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %d %d %h",
              enable,
              len,
              tau1,
              tau_noise,
              tau2,
              f.dir_table,
              f.pair_table,
              measure
          ) == 8) begin
        f.enable    = enable[0];
        f.len       = len[3:0];
        f.tau1      = tau1[15:0];
        f.tau_noise = tau_noise[15:0];
        f.tau2      = tau2[15:0];
        f.measure   = measure[0];
        frames.push_back(f);
      end
    end
    $fclose(fd);

    if (labels.size() != expected.size() || elems.size() != 72 * expected.size()) begin
      $fatal(1, "tb_dmle: %0d elements, %0d expected results and %0d labels do not agree",
             elems.size(), expected.size(), labels.size());
    end
  endtask

  // Counters
  int     n_sent;
  int     n_res;
  int     n_elem;
  int     errors;
  longint cycles;
  longint last_progress;
  bit     abort;
  bit     measuring;
  int     frame;

  // Rate of the measured frames
  longint rate_first;
  longint rate_last;
  int     rate_count;
  real    rate_worst;

  function automatic string fields(input logic [RES_W-1:0] word);
    mrs_dmle_res_t r;
    int            frac;
    r    = word;
    frac = int'(r.frac);
    return $sformatf(
        "count %0d index %0d frac %0d index2 %0d edge %0d",
        r.count,
        r.index,
        frac,
        r.index2,
        r.edge_hit
    );
  endfunction

  task automatic note_error(input string what);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("tb_dmle: ERROR %s", what);
  endtask

  // Result check, in order
  always @(posedge clk) begin
    if (rst_n && res.valid && res.ready) begin
      if (n_res >= expected.size()) begin
        note_error($sformatf(
                   "extra result %06x (%s) at cycle %0d", res.data, fields(res.data), cycles));
      end else if (n_res >= n_sent) begin
        note_error($sformatf(
                   "result %0d at cycle %0d before its detection was complete", n_res, cycles));
      end else if (res.data != expected[n_res]) begin
        note_error($sformatf(
                   "result %0d [%s]: got %s, expected %s",
                   n_res,
                   labels[n_res],
                   fields(
                       res.data
                   ),
                   fields(
                       expected[n_res]
                   )
                   ));
      end
      if (measuring) begin
        if (rate_count == 0) rate_first = cycles;
        rate_last = cycles;
        rate_count++;
      end
      n_res++;
      last_progress = cycles;
      if (n_res % 50 == 0) begin
        $display("tb_dmle: %0d of %0d results, cycle %0d", n_res, expected.size(), cycles);
      end
    end
  end

  // Held result must stay as it was
  logic             held_valid;
  logic [RES_W-1:0] held_data;

  always @(posedge clk) begin
    if (rst_n && held_valid && !(res.valid && res.data == held_data)) begin
      note_error($sformatf(
                 "result %06x withdrawn or changed while stalled, cycle %0d", held_data, cycles));
    end
    held_valid <= rst_n && res.valid && !res.ready;
    held_data  <= res.data;
  end

  // Output stalls, cycle count and watchdogs
  always @(negedge clk) begin
    res.ready <= measuring || ($urandom_range(0, 99) >= res_stall);
    cycles++;
    if (cycles - last_progress > watchdog) begin
      $fatal(1, "tb_dmle: FAIL, no progress for %0d cycles at cycle %0d, %0d of %0d results",
             watchdog, cycles, n_res, expected.size());
    end
    if (cycles > timeout) begin
      $fatal(1, "tb_dmle: FAIL, timeout after %0d cycles, %0d of %0d results", cycles, n_res,
             expected.size());
    end
  end

  // Table loads. A table write while the unit holds a detection would fire the
  // unit's own assertion, but the register block refuses such writes, so tables
  // are written here only between frames with every result out.
  int loaded_dir;
  int loaded_pair;

  task automatic write_table(input logic [TBL_ID_W-1:0] id, input string name);
    logic [WORD_W-1:0] words[$];
    read_words(name, words);
    foreach (words[n]) begin
      @(negedge clk);
      tbl.wr    <= 1'b1;
      tbl.id    <= id;
      tbl.set   <= 1'b0;
      tbl.index <= TBL_INDEX_W'(n);
      tbl.data  <= words[n][31:0];
    end
    @(negedge clk);
    tbl.wr <= 1'b0;
  endtask

  // Write noise into the azimuth DML tables, which the unit must ignore
  task automatic write_other_tables();
    repeat (64) begin
      @(negedge clk);
      tbl.wr    <= 1'b1;
      tbl.id    <= $urandom_range(0, 1) ? TBL_DIRECTION : TBL_PAIR;
      tbl.set   <= 1'($urandom_range(0, 1));
      tbl.index <= TBL_INDEX_W'($urandom_range(0, 4095));
      tbl.data  <= $urandom();
    end
    @(negedge clk);
    tbl.wr <= 1'b0;
  endtask

  task automatic load_tables(input frame_t f);
    if (f.dir_table != loaded_dir) begin
      write_table(TBL_EL_DIRECTION, $sformatf("tbl7_%0d.txt", f.dir_table));
      loaded_dir = f.dir_table;
      $display("tb_dmle: direction table %0d loaded at cycle %0d", f.dir_table, cycles);
    end
    if (f.pair_table != loaded_pair) begin
      write_table(TBL_EL_PAIR, $sformatf("tbl8_%0d.txt", f.pair_table));
      loaded_pair = f.pair_table;
      $display("tb_dmle: pair table %0d loaded at cycle %0d", f.pair_table, cycles);
    end
    write_other_tables();
    last_progress = cycles;
  endtask

  // Contexts of the two slots
  function automatic mrs_cfg_t frame_context(input frame_t f);
    mrs_cfg_t ctx;
    ctx                = '0;
    ctx.dmle           = f.enable;
    ctx.dmle_len       = f.len;
    ctx.dmle_tau1      = f.tau1;
    ctx.dmle_tau_noise = f.tau_noise;
    ctx.dmle_tau2      = f.tau2;
    return ctx;
  endfunction

  function automatic mrs_cfg_t other_context();
    mrs_cfg_t ctx;
    ctx                = '0;
    ctx.dmle           = 1'($urandom_range(0, 1));
    ctx.dmle_len       = EL_LEN_W'($urandom_range(EL_LEN_MIN, N_EL));
    ctx.dmle_tau1      = 16'($urandom());
    ctx.dmle_tau_noise = 16'($urandom());
    ctx.dmle_tau2      = 16'($urandom());
    ctx.dml_tau1       = 16'($urandom());
    ctx.ddm            = 1'($urandom_range(0, 1));
    return ctx;
  endfunction

  logic slot;

  // Set the context, then pulse the stage start. Right after a reset the start
  // falls in the first cycle out of reset.
  task automatic start_frame(input bit after_reset);
    frame_t f;
    string  tables;
    f = frames[frame];
    if (!after_reset) begin
      while (n_res < n_sent) @(negedge clk);
      if (f.enable && (f.dir_table != loaded_dir || f.pair_table != loaded_pair)) load_tables(f);
      @(negedge clk);
    end
    slot = 1'(frame % 2);
    cfg.ctx[slot]  <= frame_context(f);
    cfg.ctx[!slot] <= other_context();
    if (!after_reset) @(negedge clk);
    angle_stage.start <= 1'b1;
    angle_stage.slot  <= slot;
    angle_stage.frame <= FRAME_W'(frame);
    if (after_reset) begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    @(negedge clk);
    angle_stage.start <= 1'b0;
    measuring = f.measure;
    rate_count = 0;
    tables = $sformatf("tables %0d and %0d", f.dir_table, f.pair_table);
    if (f.measure) tables = {tables, ", rate measured"};
    $display(
        "tb_dmle: frame %0d in slot %0d at cycle %0d, enable %0d, L %0d, tau1 %0d, tau_noise %0d, tau2 %0d, %s",
        frame, slot, cycles, f.enable, f.len, f.tau1, f.tau_noise, f.tau2, tables);
    frame++;
  endtask

  // Close the rate measurement of a measured frame
  task automatic end_measure();
    real rate;
    while (n_res < n_sent) @(negedge clk);
    measuring = 1'b0;
    if (rate_count < 2) begin
      note_error("rate frame gave fewer than two results");
      return;
    end
    rate = real'(rate_last - rate_first) / (rate_count - 1);
    $display("tb_dmle: %0d back-to-back detections, %0.1f cycles per detection", rate_count, rate);
    if (rate > rate_worst) rate_worst = rate;
    if (rate > RATE_LIMIT) begin
      note_error($sformatf("%0.1f cycles per detection, above %0d", rate, RATE_LIMIT));
    end
  endtask

  // Element stream, frames started on their first element
  task automatic drive_elements(input bit after_reset);
    foreach (elems[n]) begin
      mrs_elem_t e;
      if (abort) break;
      if (elems[n][65]) begin
        elem.valid <= 1'b0;
        if (measuring) end_measure();
        start_frame(n == 0 && after_reset);
      end
      while (!measuring && $urandom_range(
          0, 99
      ) < elem_gap) begin
        elem.valid <= 1'b0;
        @(negedge clk);
      end
      e.value.i    = elems[n][19:0];
      e.value.q    = elems[n][39:20];
      e.index      = elems[n][46:40];
      e.last       = elems[n][47];
      e.noise      = elems[n][63:48];
      e.read_error = elems[n][64];
      e.ddm_exp    = elems[n][70:66];
      elem.valid <= 1'b1;
      elem.data  <= e;
      @(posedge clk);
      while (!elem.ready) @(posedge clk);
      @(negedge clk);
      n_elem++;
      last_progress = cycles;
      if (e.last) begin
        n_sent++;
        cfg.ctx[!slot] <= other_context();
      end
      if (reset_after > 0 && n_elem == reset_after) abort = 1'b1;
    end
    elem.valid <= 1'b0;
    if (measuring && !abort) end_measure();
  endtask

  // Reset with the first frame's start right behind it
  task automatic reset_block(input int length);
    rst_n = 1'b0;
    tbl.wr            <= 1'b0;
    angle_stage.start <= 1'b0;
    elem.valid        <= 1'b0;
    repeat (length) @(negedge clk);
    n_sent      = 0;
    n_elem      = 0;
    n_res       = 0;
    frame       = 0;
    abort       = 1'b0;
    measuring   = 1'b0;
    loaded_dir  = -1;
    loaded_pair = -1;
  endtask

  initial begin
    errors        = 0;
    cycles        = 0;
    last_progress = 0;
    rate_worst    = 0.0;
    held_valid    = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("elem_gap=%d", elem_gap)) elem_gap = 0;
    if (!$value$plusargs("res_stall=%d", res_stall)) res_stall = 0;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20_000;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2_000_000;
    load_all();
    $display("tb_dmle: %0d detections in %0d frames from %s, elem gap %0d%%, result stall %0d%%",
             expected.size(), frames.size(), dir, elem_gap, res_stall);
    if (frames[0].enable) $fatal(1, "tb_dmle: the first frame must have the feature off");

    tbl.wr              = 1'b0;
    angle_stage.start   = 1'b0;
    angle_stage.slot    = 1'b0;
    angle_stage.frame   = '0;
    angle_stage.aborted = 1'b0;
    angle_stage.done    = 1'b0;
    elem.valid          = 1'b0;
    cfg.ctx[0]          = '0;
    cfg.ctx[1]          = '0;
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
    reset_block($urandom_range(2, 9));

    // Reset in mid-traffic, then the whole list again
    if (reset_after > 0) begin
      drive_elements(1'b1);
      repeat ($urandom_range(1, 400)) @(negedge clk);
      $display("tb_dmle: reset after %0d elements and %0d results, cycle %0d", n_elem, n_res,
               cycles);
      reset_after = 0;
      reset_block($urandom_range(1, 4));
    end

    drive_elements(1'b1);
    while (n_res < expected.size()) @(negedge clk);
    repeat (2000) @(negedge clk);

    $display("tb_dmle: %0d results checked in %0d cycles, %0d errors", n_res, cycles, errors);
    if (rate_worst > 0.0) begin
      $display("tb_dmle: sustained rate %0.1f cycles per detection (limit %0d)", rate_worst,
               RATE_LIMIT);
    end else begin
      note_error("no rate measured");
    end
    if (errors != 0) $fatal(1, "tb_dmle: FAIL, %0d errors", errors);
    $display("tb_dmle: PASS");
    $finish;
  end

endmodule
