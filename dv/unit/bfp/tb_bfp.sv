// BFP encoder and decoder unit testbench

module tb_bfp;
  import mrs_pkg::*;

  localparam int unsigned TAG_W = 10;
  localparam int unsigned ENCODERS = 5;
  localparam int unsigned LANES_OF[ENCODERS] = '{1, 2, 4, 8, 16};
  localparam int unsigned DEC_UNIT = ENCODERS;
  localparam int unsigned TIMEOUT = 20_000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned BLOCK_W = $bits(mrs_bfp_block_t);

  typedef logic signed [SAMPLE_W-1:0] components_t[2*N_RX];

  logic                                clk;
  logic                                rst_n;
  longint unsigned                     cycle = 0;
  int                                  out_fd;
  int unsigned                         errors = 0;
  int unsigned                         stall_pct = 0;
  int unsigned                         gap_pct = 0;
  int unsigned                         active = 0;

  logic                                dec_in_valid;
  logic                                dec_in_ready;
  logic            [BLOCK_W+TAG_W-1:0] dec_in_data;
  logic                                dec_out_valid;
  logic                                dec_out_ready;
  mrs_cplx16_t     [         N_RX-1:0] dec_out_sample;
  logic                                dec_out_error;
  logic            [        TAG_W-1:0] dec_out_tag;
  longint unsigned                     dec_results = 0;

  always #1 clk = (clk === 1'b0);

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // Encoders of every lane count, each with a source and a stalling sink
  tb_bfp_enc_port #(
    .LANES(1),
    .TAG_W(TAG_W),
    .UNIT (0)
  ) u_enc1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .active   (active),
    .gap_pct  (gap_pct),
    .stall_pct(stall_pct),
    .out_fd   (out_fd)
  );

  tb_bfp_enc_port #(
    .LANES(2),
    .TAG_W(TAG_W),
    .UNIT (1)
  ) u_enc2 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .active   (active),
    .gap_pct  (gap_pct),
    .stall_pct(stall_pct),
    .out_fd   (out_fd)
  );

  tb_bfp_enc_port #(
    .LANES(4),
    .TAG_W(TAG_W),
    .UNIT (2)
  ) u_enc4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .active   (active),
    .gap_pct  (gap_pct),
    .stall_pct(stall_pct),
    .out_fd   (out_fd)
  );

  tb_bfp_enc_port #(
    .LANES(8),
    .TAG_W(TAG_W),
    .UNIT (3)
  ) u_enc8 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .active   (active),
    .gap_pct  (gap_pct),
    .stall_pct(stall_pct),
    .out_fd   (out_fd)
  );

  tb_bfp_enc_port #(
    .LANES(16),
    .TAG_W(TAG_W),
    .UNIT (4)
  ) u_enc16 (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .active   (active),
    .gap_pct  (gap_pct),
    .stall_pct(stall_pct),
    .out_fd   (out_fd)
  );

  // Decoder with its own source and sink
  mrs_tb_stream_src #(
    .W(BLOCK_W + TAG_W)
  ) u_dec_src (
    .clk  (clk),
    .valid(dec_in_valid),
    .data (dec_in_data),
    .ready(dec_in_ready)
  );

  mrs_bfp_dec #(
    .TAG_W(TAG_W)
  ) u_dec (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (dec_in_valid),
    .in_ready        (dec_in_ready),
    .in_block        (mrs_bfp_block_t'(dec_in_data[BLOCK_W+TAG_W-1:TAG_W])),
    .in_tag          (dec_in_data[TAG_W-1:0]),
    .out_valid       (dec_out_valid),
    .out_ready       (dec_out_ready),
    .out_sample      (dec_out_sample),
    .out_format_error(dec_out_error),
    .out_tag         (dec_out_tag)
  );

  always @(negedge clk) begin
    dec_out_ready <= !rst_n || (active != DEC_UNIT) ||
      (int'($urandom_range(99)) >= int'(stall_pct));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_results <= 0;
    end else begin
      if (dec_in_valid && dec_in_ready) $fdisplay(out_fd, "A %0d", cycle);
      if (dec_out_valid && dec_out_ready) begin
        $fdisplay(out_fd, "X %0d %0d %0d %h", dec_out_tag, cycle, dec_out_error, dec_out_sample);
        dec_results <= dec_results + 1;
      end
    end
  end

  // Results of the active unit since the last reset
  function automatic longint unsigned results_of(input int unsigned unit);
    case (unit)
      0: return u_enc1.results;
      1: return u_enc2.results;
      2: return u_enc4.results;
      3: return u_enc8.results;
      4: return u_enc16.results;
      default: return dec_results;
    endcase
  endfunction

  task automatic send(input int unsigned unit, input components_t comp,
                      input logic [BLOCK_W-1:0] block, input logic [TAG_W-1:0] tag,
                      input int unsigned beats);
    case (unit)
      0: u_enc1.send_block(comp, tag, beats);
      1: u_enc2.send_block(comp, tag, beats);
      2: u_enc4.send_block(comp, tag, beats);
      3: u_enc8.send_block(comp, tag, beats);
      4: u_enc16.send_block(comp, tag, beats);
      default: begin
        if (beats != 0) begin
          u_dec_src.gap_pct = gap_pct;
          u_dec_src.send({block, tag});
        end
      end
    endcase
  endtask

  task automatic idle_all();
    u_enc1.idle();
    u_enc2.idle();
    u_enc4.idle();
    u_enc8.idle();
    u_enc16.idle();
    u_dec_src.idle();
  endtask

  task automatic do_reset(input bit record);
    idle_all();
    rst_n = 1'b0;
    if (record) $fdisplay(out_fd, "R");
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until every block sent since the last reset has its result
  task automatic flush(input int unsigned unit, input longint unsigned sent);
    int unsigned guard = 0;
    idle_all();
    while (results_of(
      unit
    ) < sent) begin
      @(negedge clk);
      guard++;
      if (guard > TIMEOUT) begin
        fail($sformatf("unit %0d: %0d results for %0d blocks", unit, results_of(unit), sent));
        return;
      end
    end
    repeat (30) @(negedge clk);
    if (results_of(unit) != sent) begin
      fail($sformatf("unit %0d: %0d results for %0d blocks", unit, results_of(unit), sent));
    end
  endtask

  initial begin
    string                         stim_path;
    string                         out_path;
    string                         kind;
    string                         name;
    int                            fd;
    int                            code;
    int                            seed;
    int                            unit;
    int                            tag;
    int                            value;
    int                            reset_beats;
    bit                            reset_next;
    longint unsigned               sent;
    int unsigned                   scenarios;
    components_t                   comp;
    logic            [BLOCK_W-1:0] block;

    rst_n = 1'b0;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    unit = 0;
    sent = 0;
    scenarios = 0;
    reset_next = 1'b0;
    reset_beats = 0;
    while (!$feof(
      fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "S") begin
        code = $fscanf(fd, "%d %d %d %s", unit, gap_pct, stall_pct, name);
        // Start every scenario from reset
        do_reset(1'b0);
        active = unit;
        sent   = 0;
        scenarios++;
        $fdisplay(out_fd, "S %0d", unit);
        $display("tb_bfp: scenario %0s on unit %0d, gaps %0d%%, stalls %0d%%", name, unit, gap_pct,
                 stall_pct);
      end else if ((kind == "B") || (kind == "D")) begin
        code = $fscanf(fd, "%d", tag);
        if (kind == "B") begin
          for (int k = 0; k < 2 * N_RX; k++) begin
            code = $fscanf(fd, "%d", value);
            comp[k] = SAMPLE_W'(value);
          end
          block = '0;
        end else begin
          code = $fscanf(fd, "%h", block);
        end
        if (reset_next) begin
          send(unit, comp, block, TAG_W'(tag), reset_beats);
          do_reset(1'b1);
          reset_next = 1'b0;
          sent = 0;
        end else begin
          send(unit, comp, block, TAG_W'(tag), (unit == DEC_UNIT) ? 1 : N_RX / LANES_OF[unit]);
          sent++;
        end
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d", reset_beats);
        reset_next = 1'b1;
      end else if (kind == "F") begin
        flush(unit, sent);
        $display("tb_bfp: %0d blocks since the last reset, %0d errors so far", sent, errors);
      end else begin
        $fatal(1, "bad stimulus record %s", kind);
      end
    end
    $fdisplay(out_fd, "Q");
    $fclose(out_fd);
    $display("tb_bfp: %0d scenarios, %0d cycles, %0d errors", scenarios, cycle, errors);
    if (errors != 0) $fatal(1, "tb_bfp failed");
    $finish;
  end

endmodule
