// Sequencer cover points

module mrs_ctrl_cover (
  input logic clk,
  input logic rst_n,
  input logic admit,
  input logic armed,
  input logic set_changes,
  input logic acquiring,
  input logic angle_busy
);

  // An admission that takes a configuration naming the other table set
  table_set_switch: cover property (@(posedge clk) disable iff (!rst_n)
    admit && armed && set_changes);

  // One frame's beats arriving while the angle stage of another runs
  frame_while_angle_drains: cover property (@(posedge clk) disable iff (!rst_n)
    acquiring && angle_busy);

endmodule
