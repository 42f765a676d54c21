// Range FFT input checker

module mrs_range_fft_chk
  import mrs_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  en,
  input logic                  take,
  input logic                  at_start,
  input logic                  mid_take,
  input logic                  head_valid,
  input logic [SAMP_IDX_W-1:0] head_index,
  input logic                  head_line_last,
  input logic                  head_frame_end,
  input logic [SAMP_IDX_W-1:0] next_pos,
  input logic [           2:0] in_flight,
  input logic                  end_take,
  input logic                  end_ready
);

  // Lines arrive whole, in index order, one per block
  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (head_index == next_pos));
  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) take && at_start |-> (head_index == '0));
  a_no_end_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) mid_take && head_valid |-> !head_frame_end);
  a_last_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && head_line_last |-> (head_index != '0));

  // At most three lines between entry and output
  a_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'd3);

  // A frame end leaves only with nothing inside
  a_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_take && end_ready |-> (in_flight == '0) && !en);

endmodule
