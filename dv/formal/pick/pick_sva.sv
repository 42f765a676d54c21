// DDM rotation pick harness properties for simulation

module pick_sva
  import mrs_pkg::*;
#(
  parameter int unsigned ROW_W = 4,
  parameter int unsigned WAIT_W = 6,
  parameter int unsigned WIDE_W = 64
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   done,
  input logic                   waiting,
  input logic [     WAIT_W-1:0] wait_count,
  input logic [      ROW_W-1:0] rows,
  input logic [      ROW_W-1:0] rotation,
  input logic                   weak_rotation,
  input logic [      ROW_W-1:0] expect_rotation,
  input logic [DDM_EMPTY_W-1:0] least,
  input logic [DDM_EMPTY_W-1:0] second_least,
  input logic [ DDM_WEAK_W-1:0] weak_factor
);

  // Done once per detection, within 2 M + 6 cycles of the last power
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> waiting);
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting |-> (wait_count <= WAIT_W'(2 * rows + 6)));

  // Lowest rotation of the least empty-band power
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (rotation == expect_rotation));

  // Weak when S2 * 256 <= w * S1
  a_weak :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (weak_rotation == ((WIDE_W'(second_least) << DDM_WEAK_FRAC)
                                <= WIDE_W'(weak_factor) * WIDE_W'(least))));

endmodule

bind pick_formal pick_sva #(
  .ROW_W (ROW_W),
  .WAIT_W(WAIT_W),
  .WIDE_W(WIDE_W)
) u_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .done           (done),
  .waiting        (waiting_q),
  .wait_count     (wait_q),
  .rows           (rows_q),
  .rotation       (rotation),
  .weak_rotation  (weak_rotation),
  .expect_rotation(expect_rotation),
  .least          (least),
  .second_least   (second_least),
  .weak_factor    (weak_q)
);
