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
