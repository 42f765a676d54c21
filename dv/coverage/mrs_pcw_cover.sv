// Point-cloud writer cover points

module mrs_pcw_cover (
  input logic clk,
  input logic rst_n,
  input logic full
);

  ring_full: cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule
