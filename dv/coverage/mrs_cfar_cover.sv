// CFAR cover points

module mrs_cfar_cover #(
  parameter int unsigned RANGE_W   = 8,
  parameter int unsigned DOPPLER_W = 7,
  parameter int unsigned N_DOPPLER = 128
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 overflow,
  input logic                 hit,
  input logic [  RANGE_W-1:0] range,
  input logic [DOPPLER_W-1:0] doppler,
  input logic [DOPPLER_W-1:0] reach
);

  logic [DOPPLER_W:0] far_side;

  assign far_side = {1'b0, doppler} + {1'b0, reach};

  list_overflow: cover property (@(posedge clk) disable iff (!rst_n) overflow);

  // A detection whose Doppler training cells wrap past bin 0 or bin 127
  doppler_wrap_in_window: cover property (@(posedge clk) disable iff (!rst_n)
    hit && ((doppler < reach) || (far_side > (DOPPLER_W + 1)'(N_DOPPLER - 1))));

  range_bin_0: cover property (@(posedge clk) disable iff (!rst_n)
    hit && (range == '0));

endmodule
