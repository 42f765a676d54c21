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

module mrs_ingest_cond_cover #(
  parameter int unsigned DIFF_W = 25,
  parameter int unsigned COND_W = 17
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     valid,
  input logic signed [DIFF_W-1:0] diff_i,
  input logic signed [DIFF_W-1:0] diff_q
);

  localparam logic signed [DIFF_W-1:0] SAMPLE_MAX = DIFF_W'(2 ** (COND_W - 2) - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MIN = -DIFF_W'(2 ** (COND_W - 2));
  localparam logic signed [DIFF_W-1:0] COND_MAX = DIFF_W'(2 ** (COND_W - 1) - 1);
  localparam logic signed [DIFF_W-1:0] COND_MIN = -DIFF_W'(2 ** (COND_W - 1));

  logic beyond_sample;
  logic above_cond;
  logic below_cond;

  // Classify the mean-free sample before its saturation
  assign beyond_sample = ((diff_i > SAMPLE_MAX) && (diff_i <= COND_MAX))
                      || ((diff_i < SAMPLE_MIN) && (diff_i >= COND_MIN))
                      || ((diff_q > SAMPLE_MAX) && (diff_q <= COND_MAX))
                      || ((diff_q < SAMPLE_MIN) && (diff_q >= COND_MIN));
  assign above_cond = (diff_i > COND_MAX) || (diff_q > COND_MAX);
  assign below_cond = (diff_i < COND_MIN) || (diff_q < COND_MIN);

  // A mean-free sample that needs the seventeenth bit
  cond_beyond_16_bits: cover property (@(posedge clk) disable iff (!rst_n) valid && beyond_sample);

  // The 17-bit saturation at each rail, which only a large reciprocal reaches
  cond_saturated_high: cover property (@(posedge clk) disable iff (!rst_n) valid && above_cond);

  cond_saturated_low: cover property (@(posedge clk) disable iff (!rst_n) valid && below_cond);

endmodule
