// Free-running stand-ins for data blocks in the snapshot fetch proof

module mrs_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0]  wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0]  rdata
);

  // Any word on every read, as slot bookkeeping never depends on data
  (* anyseq *) logic [WIDTH-1:0] word;

  assign rdata = word;

endmodule

module mrs_snap_cal
  import mrs_pkg::*;
#(
  localparam int unsigned LANE_W = $clog2(AXI_DATA_W / $bits(mrs_cplx16_t))
) (
  input  logic                  clk,
  input  logic [AXI_DATA_W-1:0] beat,
  input  logic [    LANE_W-1:0] lane,
  input  logic                  zero,
  input  logic [          31:0] coef,
  output mrs_cplx_cal_t         value
);

  (* anyseq *) mrs_cplx_cal_t product;

  assign value = product;

endmodule
