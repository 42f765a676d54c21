// DDM row exponent harness properties for simulation

module row_sva
  import mrs_pkg::*;
#(
  parameter int unsigned AGE_W  = 3,
  parameter int unsigned BITS_W = 6,
  parameter int unsigned ADDR_W = 7
) (
  input logic                        clk,
  input logic                        init,
  input logic                        seen,
  input logic                        seen_last,
  input logic        [    AGE_W-1:0] age,
  input logic                        last,
  input logic                        row_valid,
  input logic        [   BITS_W-1:0] row_bits,
  input logic        [   BITS_W-1:0] row_length,
  input logic        [   BITS_W-1:0] det_bits,
  input logic        [   BITS_W-1:0] det_length,
  input logic                        row_we,
  input logic        [DDM_EXP_W-1:0] row_shift,
  input logic        [DDM_EXP_W-1:0] expect_row_shift,
  input logic                        done,
  input logic        [DDM_EXP_W-1:0] done_shift,
  input logic        [DDM_EXP_W-1:0] expect_done_shift,
  input logic signed [DDM_EXP_W-1:0] handed_exp,
  input logic signed [DDM_EXP_W-1:0] expect_exp,
  input logic                        ram_we,
  input logic        [   ADDR_W-1:0] ram_waddr,
  input logic        [   ADDR_W-1:0] expect_waddr,
  input logic                        words_exact
);

  // Bit length of the row and of the detection so far
  a_row_bits :
  assert property (@(posedge clk) !init && row_valid |-> (row_bits == row_length));
  a_det_bits :
  assert property (@(posedge clk) !init && row_valid |-> (det_bits == det_length));

  // Row shift max(B - 15, 0), one cycle after the row
  a_row_we :
  assert property (@(posedge clk) !init |-> (row_we == (age == AGE_W'(1))));
  a_row_shift :
  assert property (@(posedge clk) !init && seen |-> (row_shift == expect_row_shift));

  // Detection shift max(B - 14, 0) and exponent s - 16, after the last word
  a_done :
  assert property (@(posedge clk) !init |-> (done == ((age == AGE_W'(5)) && last)));
  a_done_shift :
  assert property (@(posedge clk) !init && seen_last |-> (done_shift == expect_done_shift));
  a_exponent :
  assert property (@(posedge clk) !init && done |-> (handed_exp == expect_exp));

  // Four words of floor(a / 2^s) a row
  a_ram_we :
  assert property (@(posedge clk) !init |-> (ram_we == ((age >= AGE_W'(2)) && (age <= AGE_W'(5)))));
  a_ram_addr :
  assert property (@(posedge clk) !init && ram_we |-> (ram_waddr == expect_waddr));
  a_ram_data :
  assert property (@(posedge clk) !init && ram_we |-> words_exact);

endmodule

bind row_formal row_sva #(
  .AGE_W (AGE_W),
  .BITS_W(BITS_W),
  .ADDR_W(ADDR_W)
) u_sva (
  .clk              (clk),
  .init             (init_q),
  .seen             (seen_q),
  .seen_last        (seen_last_q),
  .age              (age_q),
  .last             (last_q),
  .row_valid        (row_valid),
  .row_bits         (u_row.row_bits),
  .row_length       (row_length),
  .det_bits         (u_row.det_bits),
  .det_length       (det_length),
  .row_we           (row_we),
  .row_shift        (row_shift),
  .expect_row_shift (expect_row_shift),
  .done             (done),
  .done_shift       (done_shift),
  .expect_done_shift(expect_done_shift),
  .handed_exp       (handed_exp),
  .expect_exp       (expect_exp),
  .ram_we           (ram_we),
  .ram_waddr        (ram_waddr),
  .expect_waddr     ({half_q, index_q, expect_group}),
  .words_exact      (words_exact)
);
