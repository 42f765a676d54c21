// Sequencer cover points

module mrs_ctrl_cover (
  input logic clk,
  input logic rst_n,
  input logic admit,
  input logic armed,
  input logic set_changes,
  input logic angle_busy
);

  // An admission that takes a configuration naming the other table set
  table_set_switch: cover property (@(posedge clk) disable iff (!rst_n)
    admit && armed && set_changes);

  frame_while_angle_drains: cover property (@(posedge clk) disable iff (!rst_n)
    admit && angle_busy);

endmodule
