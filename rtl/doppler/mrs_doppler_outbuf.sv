// Doppler output buffer: corner turn, BFP staging and BFP blocks

module mrs_doppler_outbuf
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic bfp,

  // Transform outputs, four per cycle
  input logic                      wr_valid,
  input logic                      wr_half,
  input logic        [XFORM_W-1:0] wr_channel,
  input logic        [  TAU_W-1:0] wr_tau,
  input mrs_cplx16_t               wr_data   [LANES][RAILS],

  // Cell reads, eight channels per cycle (16-bit format)
  input  logic                     rd_en,
  input  logic                     rd_half,
  input  logic        [CELL_W-1:0] rd_cell,
  input  logic        [       1:0] rd_group,
  output mrs_cplx16_t              rd_data [OUT_BANKS],

  // Staging reads, eight receivers of one Doppler bin per cycle (BFP format)
  input  logic                        stage_rd_en,
  input  logic                        stage_rd_buffer,
  input  logic                        stage_rd_beat,
  input  logic        [DOPPLER_W-1:0] stage_rd_doppler,
  output mrs_cplx16_t                 stage_rd_data   [ENC_LANES],

  // Block writes and reads (BFP format)
  input  logic                           block_wr_en,
  input  logic           [ REGION_W-1:0] block_wr_region,
  input  logic           [DOPPLER_W-1:0] block_wr_doppler,
  input  mrs_bfp_block_t                 block_wr_data,
  input  logic                           block_rd_en,
  input  logic           [ REGION_W-1:0] block_rd_region,
  input  logic           [DOPPLER_W-1:0] block_rd_doppler,
  output mrs_bfp_block_t                 block_rd_data
);

  localparam int unsigned BANK_W = $clog2(OUT_BANKS);
  localparam int unsigned WORD_W = $bits(mrs_cplx16_t);
  localparam int unsigned SUB_W = 2;
  localparam int unsigned REGION_ROWS = REGIONS / 2;

  logic        [    BANK_W-1:0] write_select   [OUT_BANKS];
  logic                         write_bank     [OUT_BANKS];
  logic        [ OUT_ROW_W-1:0] write_row      [OUT_BANKS];
  logic        [OUT_WORD_W-1:0] write_addr;
  logic        [ OUT_ROW_W-1:0] read_row;
  logic        [OUT_WORD_W-1:0] read_addr;
  logic                         stage_write    [OUT_BANKS];
  logic                         stage_rail     [OUT_BANKS];
  logic        [OUT_WORD_W-1:0] stage_addr     [OUT_BANKS];
  mrs_cplx16_t                  stage_wdata    [OUT_BANKS];
  logic        [ OUT_ROW_W-1:0] rd_row_q;
  logic        [    BANK_W-1:0] rd_swizzle_q;
  logic                         stage_buffer_q;
  logic                         stage_swap_q;
  logic        [ OUT_ROW_W-1:0] block_row_q;
  logic        [    WORD_W-1:0] bank_rdata     [ OUT_ROWS] [OUT_BANKS];
  logic                         unused_slot;

  // 16-bit format. The bank of a sample is channel bits 2:0 XOR {Doppler MSB, bin, 0};
  // the four writes of a cycle and the eight reads of a cell then all fall in
  // different banks. The bin and Doppler MSB pick the row of the half.
  for (genvar bank = 0; bank < OUT_BANKS; bank++) begin : g_select
    assign write_select[bank] = BANK_W'(bank) ^ wr_channel[BANK_W-1:0];
    assign write_bank[bank]   = wr_valid && !bfp && !write_select[bank][0];
    assign write_row[bank]    = {wr_half, write_select[bank][1], write_select[bank][2]};
  end

  assign write_addr = {bitrev6(wr_tau), wr_channel[PAIR_CH_W-1:BANK_W]};

  // The slot of a BFP channel selects nothing here
  assign unused_slot = wr_channel[XFORM_W-1];
  assign read_row = {rd_half, rd_cell[CELL_W-1-:SUB_W]};
  assign read_addr = {rd_cell[CELL_W-SUB_W-1:0], rd_group};

  // BFP staging. Receiver x of Doppler bin d is in bank x[2:0] XOR {0, d[6], 0} at
  // word {x[3], d}: the two receivers and two rails of a write, and the eight
  // receivers of a read, each fall in different banks.
  for (genvar bank = 0; bank < OUT_BANKS; bank++) begin : g_stage
    localparam bit LANE = 1'(bank % 2);
    localparam bit SWAP = 1'((bank / 2) % 2);
    localparam bit PAIR = 1'(bank / 4);

    assign stage_write[bank] = wr_valid && bfp && (wr_channel[1] == PAIR);
    assign stage_rail[bank]  = SWAP ^ wr_channel[0];
    assign stage_addr[bank]  = {wr_channel[2], stage_rail[bank], bitrev6(wr_tau)};
    assign stage_wdata[bank] = stage_rail[bank] ? wr_data[LANE][1] : wr_data[LANE][0];
  end

  // Macros; each row has its own use in the BFP format
  for (genvar row = 0; row < OUT_ROWS; row++) begin : g_row
    localparam bit HALF = 1'(row / 4);
    localparam bit STAGE = (row % 4 == 0);
    localparam int REGION_ROW = row - 1 - int'(HALF);

    for (genvar bank = 0; bank < OUT_BANKS; bank++) begin : g_bank
      logic                  en;
      logic                  we;
      logic [OUT_WORD_W-1:0] addr;
      logic [    WORD_W-1:0] wdata;

      always_comb begin
        en    = 1'b0;
        we    = 1'b0;
        addr  = '0;
        wdata = '0;
        if (!bfp) begin
          if (write_bank[bank] && (write_row[bank] == OUT_ROW_W'(row))) begin
            en    = 1'b1;
            we    = 1'b1;
            addr  = write_addr;
            wdata = wr_data[write_select[bank][1]][write_select[bank][2]];
          end else if (rd_en && (read_row == OUT_ROW_W'(row))) begin
            en   = 1'b1;
            addr = read_addr;
          end
        end else if (STAGE) begin
          if (stage_write[bank] && (wr_half == HALF)) begin
            en    = 1'b1;
            we    = 1'b1;
            addr  = stage_addr[bank];
            wdata = stage_wdata[bank];
          end else if (stage_rd_en && (stage_rd_buffer == HALF)) begin
            en   = 1'b1;
            addr = {stage_rd_beat, stage_rd_doppler};
          end
        end else begin
          if (block_wr_en && (block_wr_region[REGION_W-1:1] == (REGION_W - 1)'(REGION_ROW))) begin
            en    = 1'b1;
            we    = 1'b1;
            addr  = {block_wr_region[0], block_wr_doppler};
            wdata = block_wr_data[bank*WORD_W+:WORD_W];
          end else if (block_rd_en
                       && (block_rd_region[REGION_W-1:1] == (REGION_W - 1)'(REGION_ROW))) begin
            en   = 1'b1;
            addr = {block_rd_region[0], block_rd_doppler};
          end
        end
      end

      mrs_ram_1p #(
        .DEPTH(OUT_WORDS),
        .WIDTH(WORD_W)
      ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[row][bank])
      );
    end
  end

  // Remember what each read addressed
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_swizzle_q <= {rd_cell[DOPPLER_W-1], rd_cell[CELL_W-1], 1'b0};
      rd_row_q     <= read_row;
    end
    if (stage_rd_en) begin
      stage_buffer_q <= stage_rd_buffer;
      stage_swap_q   <= stage_rd_doppler[DOPPLER_W-1];
    end
    if (block_rd_en) begin
      block_row_q <= OUT_ROW_W'(block_rd_region[REGION_W-1:1])
                   + ((block_rd_region[REGION_W-1:1] < (REGION_W - 1)'(REGION_ROWS / 2)) ? 3'd1 : 3'd2);
    end
  end

  // Put the channels and receivers back in order
  always_comb begin
    for (int channel = 0; channel < OUT_BANKS; channel++) begin
      rd_data[channel] = mrs_cplx16_t'(bank_rdata[rd_row_q][BANK_W'(channel)^rd_swizzle_q]);
    end
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      stage_rd_data[lane] = mrs_cplx16_t'(bank_rdata[{
        stage_buffer_q, SUB_W'(0)
      }][BANK_W'(lane)^{1'b0, stage_swap_q, 1'b0}]);
    end
    for (int bank = 0; bank < OUT_BANKS; bank++) begin
      block_rd_data[bank*WORD_W+:WORD_W] = bank_rdata[block_row_q][bank];
    end
  end

endmodule
