// CFAR overflow selection harness properties for simulation

module select_sva
  import mrs_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        final_walk_done,
  input logic [31:0] at_threshold
);

  // After the last walk exactly the list size of hits lies at or above the threshold
  a_exact : assert property (@(posedge clk) disable iff (!rst_n)
    final_walk_done |-> at_threshold == DET_MAX);

endmodule

bind select_formal select_sva u_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .final_walk_done(walk_done && (phase_q == PHASE_WALK) && (pass_q == PASS_W'(PASSES - 1))),
  .at_threshold   (at_threshold)
);
