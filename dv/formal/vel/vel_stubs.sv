// Free-running stand-ins for the datapath of the velocity disambiguation proof

// Any word on every read, as the pass order never depends on map entries
module mrs_ram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] wdata,
  output logic [ WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] word;

  assign rdata = word;

endmodule

module mrs_ram_1r1w #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [ WIDTH-1:0] wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [ WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] word;

  assign rdata = word;

endmodule

// Any product, so that every hypothesis may read any entry or none
module mrs_vel_mul #(
  parameter  int unsigned A_W = 17,
  parameter  int unsigned B_W = 12,
  localparam int unsigned P_W = A_W + B_W
) (
  input  logic                  clk,
  input  logic signed [A_W-1:0] a,
  input  logic signed [B_W-1:0] b,
  output logic signed [P_W-1:0] p
);

  (* anyseq *) logic signed [P_W-1:0] product;

  assign p = product;

endmodule
