// Elevation pair engine cover points

module mrs_dmle_pairs_cover
  import mrs_pkg::*;
  import mrs_dmle_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input mrs_dmle_ctl_t                        lane_ctl  [EL_LANES],
  input mrs_dmle_pair_t [EL_LANES-1:0]        lane_entry
);

  // Flag lanes that read a degenerate entry (g = 0) for a pair
  logic [EL_LANES-1:0] degenerate;

  for (genvar k = 0; k < EL_LANES; k++) begin : g_degenerate
    assign degenerate[k] = lane_ctl[k].pair && (lane_entry[k].gain == '0);
  end

  dmle_degenerate_pair_read: cover property (@(posedge clk) disable iff (!rst_n)
    degenerate != '0);

endmodule
