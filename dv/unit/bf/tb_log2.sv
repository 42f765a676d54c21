// Log2 table testbench

module tb_log2;

  localparam int unsigned NARROW_W = 12;
  localparam int unsigned WIDE_W = 32;
  localparam int unsigned NARROW_LOG_W = $clog2(NARROW_W) + 5;
  localparam int unsigned WIDE_LOG_W = $clog2(WIDE_W) + 5;
  localparam int unsigned REPORT_EVERY = 4096;

  logic [    NARROW_W-1:0] narrow_value;
  logic [NARROW_LOG_W-1:0] narrow_log;
  logic [      WIDE_W-1:0] wide_value;
  logic [  WIDE_LOG_W-1:0] wide_log;

  mrs_log2 #(
    .IN_W(NARROW_W)
  ) u_narrow (
    .value(narrow_value),
    .log2 (narrow_log)
  );

  mrs_log2 #(
    .IN_W(WIDE_W)
  ) u_wide (
    .value(wide_value),
    .log2 (wide_log)
  );

  initial begin
    string                    dir;
    int                       fd;
    int                       fields;
    int unsigned              width;
    logic        [WIDE_W-1:0] value;
    int unsigned              expected;
    int unsigned              got;
    int unsigned              narrow_checked;
    int unsigned              wide_checked;
    int unsigned              errors;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_log2: +dir=<vector directory> is required");
    end
    fd = $fopen({dir, "/log2.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_log2: cannot open %s/log2.txt", dir);
    end
    narrow_checked = 0;
    wide_checked   = 0;
    errors         = 0;

    // Apply each value to the instance of its width and compare with the model
    forever begin
      fields = $fscanf(fd, "%d %h %h\n", width, value, expected);
      if (fields == -1) begin
        break;
      end
      if (fields != 3) begin
        $fatal(1, "tb_log2: unparsed line after %0d values", narrow_checked + wide_checked);
      end
      if (width == NARROW_W) begin
        narrow_value = value[NARROW_W-1:0];
        #1;
        got = int'(narrow_log);
        narrow_checked++;
      end else if (width == WIDE_W) begin
        wide_value = value;
        #1;
        got = int'(wide_log);
        wide_checked++;
      end else begin
        $fatal(1, "tb_log2: no instance of width %0d", width);
      end
      if (got != expected) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_log2: width %0d value %h: log %h, model %h", width, value, got, expected);
        end
      end
      if ((narrow_checked + wide_checked) % REPORT_EVERY == 0) begin
        $display("tb_log2: %0d values checked, %0d mismatches", narrow_checked + wide_checked,
                 errors);
      end
    end
    $fclose(fd);

    // Fail on an empty set as on a mismatch
    if (narrow_checked == 0 || wide_checked == 0) begin
      $fatal(1, "tb_log2: FAIL %0d values of %0d bits and %0d of %0d bits", narrow_checked,
             NARROW_W, wide_checked, WIDE_W);
    end
    if (errors != 0) begin
      $fatal(1, "tb_log2: FAIL %0d mismatches", errors);
    end
    $display("tb_log2: PASS %0d values of %0d bits and %0d of %0d bits bit-exact", narrow_checked,
             NARROW_W, wide_checked, WIDE_W);
    $finish;
  end

endmodule
