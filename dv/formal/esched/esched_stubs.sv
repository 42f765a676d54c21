// Stand-ins for the pair engine datapath

// Return the address of each read one cycle later, and the word that
// esched_free drives after a cycle without a read, so that a read served by the
// wrong port or cycle shows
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

  logic              read_q;
  logic [ADDR_W-1:0] addr_q;

  logic [ WIDTH-1:0] word;

  always_ff @(posedge clk) begin
    read_q <= en && !we;
    addr_q <= addr;
  end

  assign rdata = read_q ? WIDTH'(addr_q) : word;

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

  logic              read_q;
  logic [ADDR_W-1:0] addr_q;

  logic [ WIDTH-1:0] word;

  always_ff @(posedge clk) begin
    read_q <= re;
    addr_q <= raddr;
  end

  assign rdata = read_q ? WIDTH'(addr_q) : word;

endmodule

// Lanes, powers and the best-pair merge carry no schedule state
module mrs_dml_power
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                        clk,
  input  mrs_dml_prod_t               r,
  output logic          [DML_P_W-1:0] p
);

  assign p = '0;

endmodule

module mrs_dmle_lane
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  mrs_dmle_ctl_t                            ctl,
  input  mrs_dmle_pair_t                           entry,
  input  mrs_dml_prod_t  [       1:0]              bcast_r,
  input  logic           [       1:0][DML_P_W-1:0] bcast_p,
  output mrs_dmle_ctl_t                            cost_ctl,
  output logic           [COST_W-1:0]              cost
);

  assign cost_ctl = '0;
  assign cost     = '0;

endmodule

module mrs_dmle_best
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  mrs_dmle_ctl_t [  EL_LANES-1:0]             cost_ctl,
  input  logic          [  EL_LANES-1:0][COST_W-1:0] cost,
  output logic                                       best_valid,
  output logic          [    COST_W-1:0]             best_cost,
  output logic          [EL_STEER_W-1:0]             best_low,
  output logic          [EL_STEER_W-1:0]             best_high
);

  assign best_valid = 1'b0;
  assign best_cost  = '0;
  assign best_low   = '0;
  assign best_high  = '0;

endmodule

// Drive the word of every stand-in RAM from free harness inputs. The RAMs
// cannot use the anyseq attribute, because read_slang ties such a wire to x
// and the optimizer then merges or folds it
module esched_free
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input logic          [EL_LANES-1:0][EL_ENTRY_W-1:0] entry_word_choice,
  input mrs_dml_prod_t [         1:0]                 product_word_choice
);

  for (genvar k = 0; k < EL_LANES; k++) begin : g_entry
    assign esched_formal.u_pairs.u_pairtab.g_bank[k].u_ram.word = entry_word_choice[k];
  end

  for (genvar z = 0; z < 2; z++) begin : g_product
    assign esched_formal.u_pairs.u_store.g_bank[z].u_ram.word = product_word_choice[z];
  end

endmodule

bind esched_formal esched_free u_free (.*);
