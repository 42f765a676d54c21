// Doppler tile buffer, four tile slots

module mrs_doppler_tilebuf
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,

  // Tile beats in loop order
  input logic                  wr_valid,
  input logic [ TILE_ID_W-1:0] wr_slot,
  input logic [    LOOP_W-1:0] wr_loop,
  input logic [           1:0] wr_group,
  input logic [AXI_DATA_W-1:0] wr_data,

  // Loops tau and tau + 64 of one word: a receiver with both bins in the 16-bit
  // format, four receivers of a block in the BFP format
  input  logic                   rd_en,
  input  logic [  TILE_ID_W-1:0] rd_slot,
  input  logic [      TAU_W-1:0] rd_tau,
  input  logic [     QUAD_W-1:0] rd_quad,
  input  logic [            1:0] rd_group,
  output logic [TILE_WORD_W-1:0] rd_word [RAILS]
);

  logic [     QUAD_W-1:0] rd_quad_q;
  logic [  TILE_ID_W-1:0] rd_slot_q;
  logic [TILE_WORD_W-1:0] bank_rdata[TILE_SLOTS][RAILS][TILE_QUADS];

  // Bank by tile slot, loop MSB and word of the beat; a beat fills one word in each
  // of four banks and a read takes one word from each of two
  for (genvar slot = 0; slot < TILE_SLOTS; slot++) begin : g_slot
    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      for (genvar quad = 0; quad < TILE_QUADS; quad++) begin : g_quad
        logic                   write;
        logic                   read;
        logic [TILE_ADDR_W-1:0] addr;

        assign write = wr_valid && (wr_slot == TILE_ID_W'(slot)) && (wr_loop[LOOP_W-1] == 1'(rail));
        assign read = rd_en && (rd_slot == TILE_ID_W'(slot)) && (rd_quad == QUAD_W'(quad));

        always_comb begin
          if (write) begin
            addr = {wr_loop[LOOP_W-2:0], wr_group};
          end else begin
            addr = {rd_tau, rd_group};
          end
        end

        mrs_ram_1p #(
          .DEPTH(TILE_BANK_DEPTH),
          .WIDTH(TILE_WORD_W)
        ) u_ram (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (addr),
          .wdata(wr_data[quad*TILE_WORD_W+:TILE_WORD_W]),
          .rdata(bank_rdata[slot][rail][quad])
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_quad_q <= rd_quad;
      rd_slot_q <= rd_slot;
    end
  end

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rd_word[rail] = bank_rdata[rd_slot_q][rail][rd_quad_q];
    end
  end

endmodule
