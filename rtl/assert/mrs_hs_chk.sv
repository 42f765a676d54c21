// Valid-ready handshake checker

// Declared as an interface because it is bound into mrs_hs_if, and an
// interface cannot hold a module instance.
interface mrs_hs_chk #(
  parameter int unsigned W = 1
) (
  input logic         clk,
  input logic         rst_n,
  input logic         valid,
  input logic         ready,
  input logic [W-1:0] data
);

  // Hold valid and data until accepted
  a_valid_held : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> valid);
  a_data_held : assert property (@(posedge clk) disable iff (!rst_n)
    valid && !ready |=> $stable(data));

  // Never valid with unknown data
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
    valid |-> !$isunknown(data));

endinterface
