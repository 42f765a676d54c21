// Ingest cover points

module mrs_ingest_cover (
  input logic clk,
  input logic rst_n,
  input logic configured,
  input logic idle,
  input logic accept,
  input logic bad_beat,
  input logic tags_match,
  input logic beat_last,
  input logic at_last_beat,
  input logic frame_start_abort,
  input logic frame_start_first_line
);

  // Abort kinds
  abort_short_line: cover property (@(posedge clk) disable iff (!rst_n)
    accept && bad_beat && tags_match && beat_last && !at_last_beat);

  abort_long_line: cover property (@(posedge clk) disable iff (!rst_n)
    accept && bad_beat && tags_match && !beat_last && at_last_beat);

  abort_bad_marker: cover property (@(posedge clk) disable iff (!rst_n)
    accept && bad_beat && !tags_match);

  abort_truncated_frame: cover property (@(posedge clk) disable iff (!rst_n)
    frame_start_abort);

  // The first line of a frame judged outside a frame, without its frame start
  missing_frame_start: cover property (@(posedge clk) disable iff (!rst_n)
    configured && idle && accept && frame_start_first_line);

endmodule

// Conditioned sample cover points

// A unit build reads the cover points ahead of the packages, so the sample
// link is rebuilt here from its widths. Its width comes in as a value and is
// checked, because a parameter taken from the interface renames the module in
// the coverage data, and the report would no longer find its points.
module mrs_ingest_cond_cover #(
  parameter int unsigned SUM_W   = 24,
  parameter int unsigned RECIP_W = 16,
  parameter int unsigned COND_W  = 17,
  parameter int unsigned IDX_W   = 8,
  parameter int unsigned RX_W    = 4,
  parameter int unsigned TX_W    = 4,
  parameter int unsigned LOOP_W  = 7,
  parameter int unsigned LINK_W  = 2 * COND_W + IDX_W + RX_W + TX_W + LOOP_W + 4
) (
  input logic                     clk,
  input logic                     rst_n,

  // Line jobs taken by the conditioning side
  input logic                     job_take,
  input logic signed [SUM_W-1:0]  job_sum_i,
  input logic signed [SUM_W-1:0]  job_sum_q,
  input logic        [RECIP_W-1:0] job_recip,
  input logic        [IDX_W:0]    job_n_samp,
  input logic        [RX_W-1:0]   job_rx,
  input logic        [TX_W-1:0]   job_tx,
  input logic        [LOOP_W-1:0] job_loop,

  // Conditioned samples
  input logic                     out_take,
  input logic        [LINK_W-1:0] out_data,
  input int unsigned              link_bits
);

  typedef struct packed {
    logic signed [COND_W-1:0] q;
    logic signed [COND_W-1:0] i;
  } cond_t;

  typedef struct packed {
    cond_t              sample;
    logic [IDX_W-1:0]   index;
    logic [RX_W-1:0]    rx;
    logic [TX_W-1:0]    tx;
    logic [LOOP_W-1:0]  loop;
    logic               slot;
    logic               line_last;
    logic               frame_end;
    logic               aborted;
  } item_t;

  localparam logic signed [COND_W-1:0] MAX_VALUE = COND_W'(32767);
  localparam logic signed [COND_W-1:0] MIN_VALUE = -COND_W'(32768);

  // Check the link width
  always @(posedge clk) begin
    if (rst_n && (link_bits != $bits(item_t))) begin
      $fatal(1, "sample link of %0d bits, the cover points expect %0d", link_bits, $bits(item_t));
    end
  end

  // Sample link fields
  item_t out;

  assign out = item_t'(out_data);

  typedef struct {
    longint      sum_i;
    longint      sum_q;
    int unsigned n_samp;
    int unsigned rx;
    int unsigned tx;
    int unsigned loop;
  } line_t;

  line_t       lines [$];
  longint      out_sum_i;
  longint      out_sum_q;
  int unsigned out_count;
  bit          out_zero;
  logic        wide;
  logic        sat_high;
  logic        sat_low;

  // Note samples beyond 16 bits
  assign wide = out_take && !out.frame_end
             && ((out.sample.i > MAX_VALUE) || (out.sample.i < MIN_VALUE)
                 || (out.sample.q > MAX_VALUE) || (out.sample.q < MIN_VALUE));

  // Compare the sum of each line that has no zeroed sample with the sum of
  // x[n] - m. A saturation moves it toward zero, and on one side only, because
  // a component can reach only the rail on the far side of its mean.
  always @(posedge clk) begin
    sat_high <= 1'b0;
    sat_low  <= 1'b0;
    if (!rst_n) begin
      lines.delete();
      out_sum_i = 0;
      out_sum_q = 0;
      out_count = 0;
      out_zero  = 1'b0;
    end else begin
      if (job_take) begin
        line_t  line;
        longint mean_i;
        longint mean_q;
        mean_i      = (longint'(job_sum_i) * longint'(job_recip) + 64'sd32768) >>> 16;
        mean_q      = (longint'(job_sum_q) * longint'(job_recip) + 64'sd32768) >>> 16;
        line.sum_i  = longint'(job_sum_i) - longint'(job_n_samp) * mean_i;
        line.sum_q  = longint'(job_sum_q) - longint'(job_n_samp) * mean_q;
        line.n_samp = int'(job_n_samp);
        line.rx     = int'(job_rx);
        line.tx     = int'(job_tx);
        line.loop   = int'(job_loop);
        lines.push_back(line);
      end
      if (out_take && !out.frame_end) begin
        out_sum_i += longint'(out.sample.i);
        out_sum_q += longint'(out.sample.q);
        out_count++;
        if ((out.sample.i == '0) && (out.sample.q == '0)) out_zero = 1'b1;
        if (out.line_last) begin
          if (lines.size() != 0) begin
            line_t line;
            line = lines.pop_front();
            if (!out_zero && (out_count == line.n_samp) && (int'(out.rx) == line.rx)
                && (int'(out.tx) == line.tx) && (int'(out.loop) == line.loop)) begin
              sat_high <= (out_sum_i < line.sum_i) || (out_sum_q < line.sum_q);
              sat_low  <= (out_sum_i > line.sum_i) || (out_sum_q > line.sum_q);
            end
          end
          out_sum_i = 0;
          out_sum_q = 0;
          out_count = 0;
          out_zero  = 1'b0;
        end
      end
    end
  end

  cond_beyond_16_bits: cover property (@(posedge clk) disable iff (!rst_n) wide);

  // Saturation of the mean-free sample at both rails
  cond_saturated_high: cover property (@(posedge clk) disable iff (!rst_n) sat_high);

  cond_saturated_low: cover property (@(posedge clk) disable iff (!rst_n) sat_low);

endmodule
