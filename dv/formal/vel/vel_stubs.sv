// Stand-ins for the datapath of the velocity disambiguation proof

// Take any word on every read from vel_free, as the pass order never depends
// on map entries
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

  logic [WIDTH-1:0] word;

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

  logic [WIDTH-1:0] word;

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

  logic signed [P_W-1:0] product;

  assign p = product;

endmodule

// Drive every RAM word and product from free harness inputs. The stand-ins
// cannot use the anyseq attribute, because read_slang ties such a wire to x
// and the optimizer then merges or folds it
module vel_free
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic        [GROUPS-1:0][KEPT_WORD_W-1:0] group_word_choice,
  input logic                    [    2*NCI_W-1:0] lines_word_choice,
  input logic signed [ RHO_S_W+DOPPLER_FULL_W-1:0] rho_product_choice,
  input logic signed [VEL_MU_W+DOPPLER_FULL_W-1:0] mu_product_choice
);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign vel_formal.u_vel.u_kept.g_group[g].u_group.word = group_word_choice[g];
  end

  assign vel_formal.u_vel.u_dilate.u_lines.word   = lines_word_choice;
  assign vel_formal.u_vel.u_hyp.u_rho_mul.product = rho_product_choice;
  assign vel_formal.u_vel.u_hyp.u_mu_mul.product  = mu_product_choice;

endmodule

bind vel_formal vel_free u_free (.*);
