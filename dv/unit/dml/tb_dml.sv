// DML1 and DML2 unit testbench

module tb_dml;
  import mrs_pkg::*;

  localparam int unsigned ELEMS = 72;
  localparam int unsigned STEERS = 256;
  localparam int unsigned WORD_W = 71;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if angle_stage ();
  mrs_prod_if prod ();

  mrs_hs_if #(
    .W($bits(mrs_elem_t))
  ) elem (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml1_res_t))
  ) res1 (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W($bits(mrs_dml2_res_t))
  ) res2 (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_dml1 u_dml1 (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .elem       (elem),
    .prod       (prod),
    .res        (res1)
  );

  mrs_dml2 u_dml2 (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .prod       (prod),
    .res        (res2)
  );

  // Stimulus and expected results
  string              dir;
  logic  [WORD_W-1:0] elems       [$];
  logic  [      67:0] frames      [$];
  logic  [      18:0] exp1        [$];
  logic  [      16:0] exp2        [$];
  logic  [      35:0] expr        [$];
  logic  [      31:0] tbl5        [$];
  logic  [      31:0] tbl6        [$];
  int                 elem_gap;
  int                 res1_stall;
  int                 res2_stall;
  int                 timeout;
  int                 reset_after;
  int                 pair_table;
  bit                 dump;
  int                 fd_res1;
  int                 fd_res2;
  int                 fd_prod;

  task automatic read_file(input string name, input int bits, ref logic [WORD_W-1:0] words[$]);
    int                fd;
    logic [WORD_W-1:0] word;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_dml: cannot open %s/%s", dir, name);
    end
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h", word) == 1) words.push_back(word & ((WORD_W'(1) << bits) - 1));
    end
    $fclose(fd);
  endtask

  task automatic load_all();
    logic [WORD_W-1:0] words[$];
    int                fd;
    logic [      15:0] a;
    logic [      15:0] b;
    logic [      15:0] c;
    logic [      15:0] d;
    logic [       3:0] t;
    read_file("elem.txt", WORD_W, words);
    foreach (words[n]) elems.push_back(words[n]);
    words.delete();
    read_file("exp1.txt", 19, words);
    foreach (words[n]) exp1.push_back(19'(words[n]));
    words.delete();
    read_file("exp2.txt", 17, words);
    foreach (words[n]) exp2.push_back(17'(words[n]));
    words.delete();
    read_file("expr.txt", 36, words);
    foreach (words[n]) expr.push_back(36'(words[n]));
    words.delete();
    read_file("tbl5.txt", 32, words);
    foreach (words[n]) tbl5.push_back(32'(words[n]));
    words.delete();
    read_file("tbl6.txt", 32, words);
    foreach (words[n]) tbl6.push_back(32'(words[n]));
    fd = $fopen({dir, "/cfg.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%h %h %h %h %h", a, b, c, d, t) == 5) frames.push_back({t, a, b, c, d});
    end
    $fclose(fd);
  endtask

  // Counters
  int n_det_sent;
  int n_req_sent;
  int n_res1;
  int n_res2;
  int n_prod;
  int errors;
  int cycles;
  int n_elem_sent;
  bit abort;

  // Throughput and latency
  longint first_res1;
  longint last_res1;
  longint first_res2;
  longint last_res2;
  longint req_time[$];
  longint row_time[$];
  longint row_latency_min;
  longint latency_max;
  longint latency_min;

  function automatic int requests_through(input int detections);
    int count = 0;
    for (int n = 0; n < detections; n++) begin
      count += int'(exp1[n][1]);
    end
    return count;
  endfunction

  task automatic note_error(input string what);
    errors++;
    if (errors <= 20) begin
      $display("tb_dml: ERROR %s", what);
    end
  endtask

  // Result checks
  always @(posedge clk) begin
    if (rst_n && res1.valid && res1.ready) begin
      if (dump) $fdisplay(fd_res1, "%05x", res1.data);
      if (n_res1 >= exp1.size()) begin
        note_error($sformatf("extra DML1 result %05x", res1.data));
      end else if (res1.data != exp1[n_res1]) begin
        note_error($sformatf(
                   "DML1 result %0d: got %05x expected %05x", n_res1, res1.data, exp1[n_res1]));
      end
      if (n_res1 == 0) first_res1 = cycles;
      last_res1 = cycles;
      n_res1++;
      if (n_res1 % 100 == 0) begin
        $display("tb_dml: %0d DML1 results, %0d DML2 results, cycle %0d", n_res1, n_res2, cycles);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && res2.valid && res2.ready) begin
      if (dump) $fdisplay(fd_res2, "%05x", res2.data);
      if (n_res2 >= exp2.size()) begin
        note_error($sformatf("extra DML2 result %05x", res2.data));
      end else if (res2.data != exp2[n_res2]) begin
        note_error($sformatf(
                   "DML2 result %0d: got %05x expected %05x", n_res2, res2.data, exp2[n_res2]));
      end
      if (n_res2 == 0) first_res2 = cycles;
      last_res2 = cycles;
      n_res2++;
    end
  end

  // Row to result latency, up to the result's first valid cycle
  bit        res1_seen;
  mrs_elem_t elem_seen;

  assign elem_seen = elem.data;

  always @(posedge clk) begin
    if (rst_n && elem.valid && elem.ready && elem_seen.last) begin
      row_time.push_back(cycles);
    end
    if (rst_n && res1.valid && !res1_seen && (row_time.size() != 0)) begin
      longint wait_cycles;
      wait_cycles = cycles - row_time.pop_front();
      if (wait_cycles < row_latency_min) row_latency_min = wait_cycles;
    end
    res1_seen = rst_n && res1.valid && !res1.ready;
  end

  // Request to result latency, up to the result's first valid cycle
  bit res2_seen;

  always @(posedge clk) begin
    if (rst_n && prod.req_valid) begin
      req_time.push_back(cycles);
    end
    if (rst_n && res2.valid && !res2_seen && (req_time.size() != 0)) begin
      longint wait_cycles;
      wait_cycles = cycles - req_time.pop_front();
      if (wait_cycles > latency_max) latency_max = wait_cycles;
      if (wait_cycles < latency_min) latency_min = wait_cycles;
    end
    res2_seen = rst_n && res2.valid && !res2.ready;
  end

  always @(posedge clk) begin
    if (rst_n && prod.wr_valid) begin
      if (dump) $fdisplay(fd_prod, "%09x", prod.wr_data);
      if (n_prod >= expr.size()) begin
        note_error("extra product write");
      end else if ({prod.wr_data.q, prod.wr_data.i} != expr[n_prod]) begin
        note_error($sformatf(
                   "product %0d of detection %0d: got %09x expected %09x",
                   n_prod % STEERS,
                   n_prod / STEERS,
                   prod.wr_data,
                   expr[n_prod]
                   ));
      end else if (prod.wr_index != STEERS'(n_prod % STEERS)) begin
        note_error($sformatf("product index %0d, expected %0d", prod.wr_index, n_prod % STEERS));
      end
      n_prod++;
    end
  end

  // Result backpressure
  always @(negedge clk) begin
    res1.ready <= ($urandom_range(0, 99) >= res1_stall);
    res2.ready <= ($urandom_range(0, 99) >= res2_stall);
    cycles++;
    if (cycles > timeout) begin
      $fatal(1, "tb_dml: timeout after %0d cycles, %0d of %0d DML1 and %0d of %0d DML2 results",
             cycles, n_res1, exp1.size(), n_res2, exp2.size());
    end
  end

  // Table loads through the table port
  task automatic write_table(input logic [TBL_ID_W-1:0] id, ref logic [31:0] words[$]);
    foreach (words[n]) begin
      @(negedge clk);
      tbl.wr    <= 1'b1;
      tbl.id    <= id;
      tbl.set   <= 1'b0;
      tbl.index <= TBL_INDEX_W'(n);
      tbl.data  <= words[n];
    end
    @(negedge clk);
    tbl.wr <= 1'b0;
  endtask

  // Frame start with its thresholds in the slot's context
  int frame;

  task automatic start_frame();
    logic     [67:0] f;
    mrs_cfg_t        ctx;
    logic            slot;
    f = frames[frame];
    if (int'(f[67:64]) != pair_table) begin
      logic [WORD_W-1:0] words      [$];
      logic [      31:0] table_words[$];
      pair_table = int'(f[67:64]);
      if (pair_table == 0) begin
        read_file("tbl6.txt", 32, words);
      end else begin
        read_file($sformatf("tbl6_%0d.txt", pair_table), 32, words);
      end
      foreach (words[n]) table_words.push_back(32'(words[n]));
      write_table(TBL_PAIR, table_words);
      $display("tb_dml: pair table %0d loaded at cycle %0d", pair_table, cycles);
    end
    slot              = 1'(frame % 2);
    ctx               = '0;
    ctx.dml_tau1      = f[63:48];
    ctx.dml_tau_noise = f[47:32];
    ctx.dml_tau2      = f[31:16];
    ctx.dml_req_cap   = 13'(f[15:0]);
    @(negedge clk);
    cfg.ctx[slot]  <= ctx;
    cfg.ctx[!slot] <= '0;
    @(negedge clk);
    angle_stage.start <= 1'b1;
    angle_stage.slot  <= slot;
    @(negedge clk);
    angle_stage.start <= 1'b0;
    $display("tb_dml: frame %0d in slot %0d, tau1 %0d, tau_noise %0d, tau2 %0d, cap %0d", frame,
             slot, ctx.dml_tau1, ctx.dml_tau_noise, ctx.dml_tau2, ctx.dml_req_cap);
    frame++;
  endtask

  // Element stream
  task automatic drive_elements();
    foreach (elems[n]) begin
      mrs_elem_t e;
      if (abort) break;
      if (elems[n][65]) begin
        @(negedge clk);
        elem.valid <= 1'b0;
        while (n_res1 < n_det_sent || n_res2 < requests_through(
            n_det_sent
        )) begin
          @(negedge clk);
        end
        start_frame();
      end
      while ($urandom_range(
          0, 99
      ) < elem_gap) begin
        @(negedge clk);
        elem.valid <= 1'b0;
      end
      e.value.i    = elems[n][19:0];
      e.value.q    = elems[n][39:20];
      e.index      = elems[n][46:40];
      e.last       = elems[n][47];
      e.noise      = elems[n][63:48];
      e.read_error = elems[n][64];
      e.ddm_exp    = elems[n][70:66];
      @(negedge clk);
      elem.valid <= 1'b1;
      elem.data  <= e;
      @(posedge clk);
      while (!elem.ready) @(posedge clk);
      if (e.last) n_det_sent++;
      n_elem_sent++;
      if (reset_after > 0 && n_elem_sent == reset_after) abort = 1'b1;
    end
    @(negedge clk);
    elem.valid <= 1'b0;
  endtask

  initial begin
    int reset_cycles;
    n_det_sent = 0;
    n_elem_sent = 0;
    n_res1 = 0;
    n_res2 = 0;
    n_prod = 0;
    errors = 0;
    cycles = 0;
    frame = 0;
    pair_table = 0;
    abort = 1'b0;
    res1_seen = 1'b0;
    res2_seen = 1'b0;
    latency_max = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("elem_gap=%d", elem_gap)) elem_gap = 0;
    if (!$value$plusargs("res1_stall=%d", res1_stall)) res1_stall = 0;
    if (!$value$plusargs("res2_stall=%d", res2_stall)) res2_stall = 0;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 5_000_000;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    latency_min = 1 << 30;
    row_latency_min = 1 << 30;
    dump = $test$plusargs("dump");
    load_all();
    $display("tb_dml: %0d detections, %0d requests, %0d frames from %s", exp1.size(), exp2.size(),
             frames.size(), dir);
    if (dump) begin
      fd_res1 = $fopen({dir, "/res1.txt"}, "w");
      fd_res2 = $fopen({dir, "/res2.txt"}, "w");
      fd_prod = $fopen({dir, "/prod.txt"}, "w");
    end

    // Reset, then the large tables
    rst_n             = 1'b0;
    tbl.wr            = 1'b0;
    angle_stage.start = 1'b0;
    angle_stage.slot  = 1'b0;
    elem.valid        = 1'b0;
    reset_cycles      = $urandom_range(2, 9);
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_dml: loading %0d direction words and %0d pair words", tbl5.size(), tbl6.size());
    write_table(TBL_DIRECTION, tbl5);
    write_table(TBL_PAIR, tbl6);
    $display("tb_dml: tables loaded at cycle %0d, elem gap %0d%%, result stall %0d%% and %0d%%",
             cycles, elem_gap, res1_stall, res2_stall);

    // Reset in mid-traffic, then start again from a clean block
    if (reset_after > 0) begin
      drive_elements();
      repeat ($urandom_range(1, 400)) @(negedge clk);
      $display("tb_dml: reset after %0d elements, %0d DML1 and %0d DML2 results, cycle %0d",
               n_elem_sent, n_res1, n_res2, cycles);
      rst_n = 1'b0;
      elem.valid = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      n_det_sent  = 0;
      n_elem_sent = 0;
      n_res1      = 0;
      n_res2      = 0;
      res2_seen   = 1'b0;
      res1_seen   = 1'b0;
      row_time.delete();
      n_prod      = 0;
      frame       = 0;
      pair_table  = 0;
      abort       = 1'b0;
      reset_after = 0;
      req_time.delete();
      rst_n = 1'b1;
      write_table(TBL_DIRECTION, tbl5);
      write_table(TBL_PAIR, tbl6);
      $display("tb_dml: tables reloaded at cycle %0d", cycles);
    end

    drive_elements();
    while (n_res1 < exp1.size() || n_res2 < exp2.size()) @(negedge clk);
    repeat (2000) @(negedge clk);

    if (n_prod != expr.size()) begin
      note_error($sformatf("%0d product writes, expected %0d", n_prod, expr.size()));
    end
    if (dump) begin
      $fclose(fd_res1);
      $fclose(fd_res2);
      $fclose(fd_prod);
    end
    $display("tb_dml: %0d DML1 results, %0d DML2 results, %0d products checked in %0d cycles",
             n_res1, n_res2, n_prod, cycles);
    if (n_res1 > 1) begin
      $display("tb_dml: DML1 results every %0.1f cycles, last element to result at least %0d",
               real'(last_res1 - first_res1) / (n_res1 - 1), row_latency_min);
    end
    if (n_res2 > 1) begin
      $display("tb_dml: DML2 results every %0.1f cycles, request to result %0d to %0d cycles",
               real'(last_res2 - first_res2) / (n_res2 - 1), latency_min, latency_max);
    end
    if (errors != 0) begin
      $fatal(1, "tb_dml: FAIL, %0d errors", errors);
    end
    $display("tb_dml: PASS");
    $finish;
  end

endmodule
