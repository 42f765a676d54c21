// Valid-ready link

interface mrs_hs_if #(
  parameter int unsigned W = 1
) (
  input logic clk,
  input logic rst_n
);

  logic         valid;
  logic         ready;
  logic [W-1:0] data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);

endinterface
