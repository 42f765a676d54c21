// Beamformer unit testbench

module tb_bf;
  import mrs_pkg::*;

  localparam int unsigned ELEMS = N_AZ + N_EL;
  localparam int unsigned MAX_DET = 2048;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned PERIOD_LIMIT = 256;
  localparam int unsigned ELEM_BITS = $bits(mrs_elem_t);
  localparam int unsigned RES_BITS = $bits(mrs_bf_res_t);

  logic clk;
  logic rst_n;

  mrs_stage_if angle_stage ();
  mrs_hs_if #(
    .W(ELEM_BITS)
  ) elem (
    .clk  (clk),
    .rst_n(rst_n)
  );
  mrs_hs_if #(
    .W(RES_BITS)
  ) res (
    .clk  (clk),
    .rst_n(rst_n)
  );

  mrs_bf dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .angle_stage(angle_stage),
    .elem       (elem),
    .res        (res)
  );

  logic        [ELEM_BITS-1:0] elems          [MAX_DET*ELEMS];
  logic        [ RES_BITS-1:0] expected       [      MAX_DET];
  string                       dir;
  int                          count;
  int                          burst;
  int                          gap_pct;
  int                          ready_pct;
  int                          reset_at;
  int unsigned                 checked;
  bit                          reset_done;
  int                          out_file;

  int unsigned                 cycle;
  int unsigned                 sent;
  int unsigned                 received;
  int unsigned                 errors;
  int unsigned                 idle_cycles;
  int unsigned                 first_take;
  int unsigned                 result_cycle   [      MAX_DET];
  logic                        drive_valid;
  logic        [ELEM_BITS-1:0] drive_data;
  logic                        take_ready;
  logic                        started = 1'b0;

  assign elem.valid = drive_valid;
  assign elem.data  = drive_data;
  assign res.ready  = take_ready;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Load the detections and expected results
  initial begin
    int fd;
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_bf: +dir=<vector directory> is required");
    end
    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_bf: cannot open %s/params.txt", dir);
    end
    if ($fscanf(fd, "%d %d %d %d %d", count, burst, gap_pct, ready_pct, reset_at) != 5) begin
      $fatal(1, "tb_bf: bad params.txt");
    end
    $fclose(fd);
    if (count > MAX_DET || burst < 2 || burst > count) begin
      $fatal(1, "tb_bf: %0d detections with burst %0d not supported", count, burst);
    end
    $readmemh({dir, "/elems.hex"}, elems, 0, count * ELEMS - 1);
    $readmemh({dir, "/expect.hex"}, expected, 0, count - 1);
    out_file = $fopen({dir, "/out.hex"}, "w");
    $display("tb_bf: %0d detections, first %0d without stalls, then %0d%% gaps and %0d%% ready",
             count, burst, gap_pct, ready_pct);
  end

  // Reset, then one angle stage start
  initial begin
    rst_n               = 1'b0;
    angle_stage.start   = 1'b0;
    angle_stage.frame   = '0;
    angle_stage.slot    = 1'b0;
    angle_stage.aborted = 1'b0;
    angle_stage.done    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    angle_stage.start <= 1'b1;
    @(posedge clk);
    angle_stage.start <= 1'b0;
    started           <= 1'b1;
  end

  // Drive elements, holding each until it is taken
  always @(posedge clk) begin
    automatic int unsigned next = sent;
    if (!rst_n || !started) begin
      drive_valid <= 1'b0;
      drive_data  <= '0;
    end else begin
      if (drive_valid && elem.ready) begin
        if (next == 0) begin
          first_take = cycle;
        end
        next = next + 1;
      end
      if (drive_valid && !elem.ready) begin
        drive_valid <= 1'b1;
      end else if (next < count * ELEMS && (next / ELEMS < burst || $urandom_range(
          99
        ) >= gap_pct)) begin
        drive_valid <= 1'b1;
        drive_data  <= elems[next];
      end else begin
        drive_valid <= 1'b0;
      end
      sent <= next;
      if (reset_at != 0 && !reset_done && next == reset_at * ELEMS + ELEMS / 2) begin
        reset_done = 1'b1;
        reset_in_traffic();
      end
    end
  end

  // Reset in the middle of a detection; its results and those in flight are lost
  task automatic reset_in_traffic();
    rst_n       <= 1'b0;
    drive_valid <= 1'b0;
    @(posedge clk);
    $display("tb_bf: reset at cycle %0d in detection %0d, %0d results in", cycle, reset_at,
             received);
    sent     = (reset_at + 1) * ELEMS;
    received = reset_at + 1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Take results and compare them with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      take_ready <= 1'b0;
    end else begin
      take_ready <= (received < burst) || ($urandom_range(99) < ready_pct);
      if (res.valid && res.ready) begin
        check_result(res.data);
      end
    end
  end

  task automatic check_result(input logic [RES_BITS-1:0] word);
    mrs_bf_res_t got;
    mrs_bf_res_t want;
    got  = word;
    want = expected[received];
    $fdisplay(out_file, "%0d %07x", received, word);
    result_cycle[received] = cycle;
    if (got !== want) begin
      errors++;
      $display(
        "tb_bf: MISMATCH detection %0d: az %0d el %0d frac %0d snr %0d, expected az %0d el %0d frac %0d snr %0d",
        received, got.az_beam, got.el_beam, int'($signed(got.el_frac)), got.beam_snr, want.az_beam,
        want.el_beam, int'($signed(want.el_frac)), want.beam_snr);
    end
    received++;
    checked++;
    if (received % 40 == 0) begin
      $display("tb_bf: %0d of %0d results checked, %0d mismatches", received, count, errors);
    end
  endtask

  // Stop when every result is in or nothing moves
  always @(posedge clk) begin
    if (rst_n && !(res.valid && res.ready) && !(elem.valid && elem.ready)) begin
      idle_cycles <= idle_cycles + 1;
    end else begin
      idle_cycles <= 0;
    end
    if (idle_cycles > STALL_LIMIT) begin
      $fatal(1, "tb_bf: no progress for %0d cycles, %0d of %0d results", STALL_LIMIT, received,
             count);
    end
    if (received == count && count != 0) begin
      finish();
    end
  end

  task automatic finish();
    real period;
    period = real'(result_cycle[burst-1] - result_cycle[0]) / real'(burst - 1);
    $fclose(out_file);
    $display("tb_bf: first result %0d cycles after the first element",
             result_cycle[0] - first_take);
    $display("tb_bf: %0.1f cycles per detection over the first %0d unstalled detections", period,
             burst);
    if (period > PERIOD_LIMIT) begin
      errors++;
      $display("tb_bf: FAIL throughput above %0d cycles per detection", PERIOD_LIMIT);
    end
    if (errors != 0) begin
      $fatal(1, "tb_bf: FAIL %0d errors in %0d detections", errors, count);
    end
    $display("tb_bf: PASS %0d results bit-exact, %0d lost to the reset", checked, count - checked);
    $finish;
  endtask

endmodule
