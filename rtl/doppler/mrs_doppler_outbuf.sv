// Doppler output corner-turn buffer

module mrs_doppler_outbuf
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,

  // Transform outputs, four per cycle
  input logic                        wr_valid,
  input logic                        wr_half,
  input logic        [PAIR_CH_W-1:0] wr_channel,
  input logic        [    TAU_W-1:0] wr_tau,
  input mrs_cplx16_t                 wr_data   [LANES][RAILS],

  // Cell reads, eight channels per cycle
  input  logic                     rd_en,
  input  logic                     rd_half,
  input  logic        [CELL_W-1:0] rd_cell,
  input  logic        [       1:0] rd_group,
  output mrs_cplx16_t              rd_data [OUT_BANKS]
);

  localparam int unsigned BANK_W = $clog2(OUT_BANKS);
  localparam int unsigned WORD_W = $bits(mrs_cplx16_t);
  localparam int unsigned HALVES = 2;

  logic [BANK_W-1:0] rd_swizzle_q;
  logic              rd_half_q;
  logic [WORD_W-1:0] bank_rdata   [HALVES][OUT_BANKS];

  // Bank of a sample: channel bits 2:0 XOR {Doppler MSB, bin, 0}. The four writes
  // of a cycle and the eight reads of a cell then all fall in different banks.
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    for (genvar bank = 0; bank < OUT_BANKS; bank++) begin : g_bank
      logic [    BANK_W-1:0] select;
      logic                  write;
      logic                  read;
      logic [OUT_ADDR_W-1:0] addr;
      logic [    WORD_W-1:0] wdata;

      assign select = BANK_W'(bank) ^ wr_channel[BANK_W-1:0];
      assign write  = wr_valid && (wr_half == 1'(half)) && !select[0];
      assign read   = rd_en && (rd_half == 1'(half));
      assign wdata  = wr_data[select[1]][select[2]];

      always_comb begin
        if (write) begin
          addr = {select[1], select[2], bitrev6(wr_tau), wr_channel[PAIR_CH_W-1:BANK_W]};
        end else begin
          addr = {rd_cell, rd_group};
        end
      end

      mrs_ram_1p #(
        .DEPTH(OUT_BANK_DEPTH),
        .WIDTH(WORD_W)
      ) u_ram (
        .clk  (clk),
        .en   (write || read),
        .we   (write),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[half][bank])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_swizzle_q <= {rd_cell[DOPPLER_W-1], rd_cell[CELL_W-1], 1'b0};
      rd_half_q    <= rd_half;
    end
  end

  // Put the channels back in order
  always_comb begin
    for (int channel = 0; channel < OUT_BANKS; channel++) begin
      rd_data[channel] = mrs_cplx16_t'(bank_rdata[rd_half_q][BANK_W'(channel)^rd_swizzle_q]);
    end
  end

endmodule
