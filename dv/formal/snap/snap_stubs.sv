// Stand-ins for data blocks in the snapshot fetch proof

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

  // Take any word on every read from snap_free, as slot bookkeeping never
  // depends on data
  logic [WIDTH-1:0] word;

  assign rdata = word;

endmodule

module mrs_snap_cal
  import mrs_pkg::*;
#(
  localparam int unsigned COEF_W = 16
) (
  input  logic                         clk,
  input  mrs_cplx16_t                  sample,
  input  logic          [2*COEF_W-1:0] coef,
  output mrs_cplx_cal_t                value
);

  mrs_cplx_cal_t product;

  assign value = product;

endmodule

module mrs_snap_ddm
  import mrs_pkg::*;
#(
  parameter int unsigned SLOTS = 16,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned ROW_W = TX_W
) (
  input logic clk,
  input logic rst_n,

  input logic                  frame_start,
  input logic [    SLOT_W-1:0] first_slot,
  input logic                  enable,
  input logic [     ROW_W-1:0] rows,
  input logic [     ROW_W-1:0] n_ddm,
  input logic [DDM_WEAK_W-1:0] weak_factor,

  input  logic [    SLOTS-1:0] slot_landed,
  output logic [   SLOT_W-1:0] next_slot,
  input  logic [DOPPLER_W-1:0] next_doppler,

  output logic                     pair_read,
  output logic        [SLOT_W-1:0] pair_slot,
  output logic        [ ROW_W-1:0] pair_index,
  input  mrs_cplx16_t [  N_RX-1:0] pair_data,

  input  logic                   cal_read,
  input  logic                   cal_half,
  input  logic        [CH_W-1:0] cal_channel,
  input  logic                   cal_zero,
  output mrs_cplx16_t            cal_sample,

  output logic         head_ready,
  output logic         head_half,
  output mrs_ddm_res_t head_result,
  input  logic         head_taken,
  input  logic         release_valid,
  input  logic         release_half
);

  // Tie every output low, as the proof keeps to TDM frames
  assign next_slot   = '0;
  assign pair_read   = 1'b0;
  assign pair_slot   = '0;
  assign pair_index  = '0;
  assign cal_sample  = '0;
  assign head_ready  = 1'b0;
  assign head_half   = 1'b0;
  assign head_result = '0;

endmodule

module mrs_snap_vel
  import mrs_pkg::*;
#(
  parameter int unsigned TAG_W = 1
) (
  input logic           clk,
  input logic           rst_n,
        mrs_tbl_if.unit tbl,
  input logic           table_set,

  input logic                       channel_valid,
  input logic        [    CH_W-1:0] channel,
  input logic                       rotate,
  input logic signed [VEL_KS_W-1:0] wraps,

  input mrs_cplx16_t             sample,
  input logic        [TAG_W-1:0] tag,

  output logic                    out_valid,
  output mrs_cplx16_t             out_sample,
  output logic        [TAG_W-1:0] out_tag
);

  // Tie every output low, as the proof keeps to frames without the rotation
  assign out_valid  = 1'b0;
  assign out_sample = '0;
  assign out_tag    = '0;

endmodule

// Drive every RAM word and the calibration product from free harness inputs.
// The words cannot carry the anyseq attribute, because read_slang ties such a
// wire to x and the optimizer then merges or folds it
module snap_free
  import mrs_pkg::*;
(
  input logic            [CH_W-1:0] map_word_choice,
  input logic            [    31:0] cal_word_choice,
  input logic [2:0][AXI_DATA_W-1:0] bank_word_choice,
  input mrs_cplx_cal_t              product_choice
);

  assign snap_formal.u_snap.u_map.word        = map_word_choice;
  assign snap_formal.u_snap.u_cal.word        = cal_word_choice;
  assign snap_formal.u_snap.u_cal_mul.product = product_choice;

  for (genvar k = 0; k < 3; k++) begin : g_bank
    assign snap_formal.u_snap.u_land.g_bank[k].u_bank.word = bank_word_choice[k];
  end

endmodule

bind snap_formal snap_free u_free (.*);
