// Snapshot landing buffer

module mrs_snap_land
  import mrs_pkg::*;
#(
  parameter int unsigned SLOTS = 16,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned POS_W = $clog2(SNAP_BEATS),
  localparam int unsigned POSITIONS = 2 ** POS_W,
  localparam int unsigned BANKS = 3,
  localparam int unsigned BANK_W = $clog2(BANKS),
  localparam int unsigned SELECTS = 2 ** BANK_W,
  localparam int unsigned ROWS = SNAP_BEATS / BANKS,
  localparam int unsigned ROW_W = $clog2(ROWS),
  localparam int unsigned BANK_DEPTH = SLOTS * ROWS,
  localparam int unsigned BANK_ADDR_W = SLOT_W + ROW_W,
  localparam int unsigned BLOCK_BITS = N_RX * $bits(mrs_cplx16_t)
) (
  input logic clk,

  // A 16-bit beat at its position in the snapshot
  input logic                  raw_valid,
  input logic [    SLOT_W-1:0] raw_slot,
  input logic [     POS_W-1:0] raw_pos,
  input logic [AXI_DATA_W-1:0] raw_data,

  // A decoded block, which fills positions 2t and 2t + 1
  input logic                  block_valid,
  input logic [    SLOT_W-1:0] block_slot,
  input logic [      TX_W-1:0] block_index,
  input logic [BLOCK_BITS-1:0] block_data,

  // The beat that holds a channel, in the next cycle
  input  logic                  read,
  input  logic [    SLOT_W-1:0] read_slot,
  input  logic [     POS_W-1:0] read_pos,
  output logic [AXI_DATA_W-1:0] read_data,

  // Both beats of block p, in the next cycle
  input  logic                  pair_read,
  input  logic [    SLOT_W-1:0] pair_slot,
  input  logic [      TX_W-1:0] pair_index,
  output logic [BLOCK_BITS-1:0] pair_data
);

  typedef logic [BANK_W-1:0] bank_table_t[POSITIONS];
  typedef logic [ROW_W-1:0] row_table_t[POSITIONS];

  // Position p sits in bank p mod 3 at row p / 3 of its slot, so that the two
  // halves of a decoded block always land in different banks. Positions past
  // the snapshot map to row 0 of bank 0.
  function automatic bank_table_t bank_table();
    bank_table_t table_out;
    for (int p = 0; p < POSITIONS; p++) begin
      table_out[p] = (p < SNAP_BEATS) ? BANK_W'(p % BANKS) : '0;
    end
    return table_out;
  endfunction

  function automatic row_table_t row_table();
    row_table_t table_out;
    for (int p = 0; p < POSITIONS; p++) begin
      table_out[p] = (p < SNAP_BEATS) ? ROW_W'(p / BANKS) : '0;
    end
    return table_out;
  endfunction

  localparam bank_table_t POS_BANK = bank_table();
  localparam row_table_t POS_ROW = row_table();

  logic [      POS_W-1:0] low_pos;
  logic [      POS_W-1:0] high_pos;
  logic [ AXI_DATA_W-1:0] low_data;
  logic [ AXI_DATA_W-1:0] high_data;
  logic [     BANK_W-1:0] read_bank;
  logic [BANK_ADDR_W-1:0] read_addr;
  logic [     BANK_W-1:0] read_bank_q;
  logic [ AXI_DATA_W-1:0] bank_rdata       [SELECTS];
  logic [      POS_W-1:0] pair_low_pos;
  logic [      POS_W-1:0] pair_high_pos;
  logic [     BANK_W-1:0] pair_low_bank_q;
  logic [     BANK_W-1:0] pair_high_bank_q;

  // Split a decoded block into receivers 0 to 7 and 8 to 15
  assign low_pos   = {block_index, 1'b0};
  assign high_pos  = {block_index, 1'b1};
  assign low_data  = block_data[AXI_DATA_W-1:0];
  assign high_data = block_data[BLOCK_BITS-1:AXI_DATA_W];

  // Read the bank of the position, and pick it in the next cycle
  assign read_bank = POS_BANK[read_pos];
  assign read_addr = {read_slot, POS_ROW[read_pos]};

  always_ff @(posedge clk) begin
    if (read) begin
      read_bank_q <= read_bank;
    end
  end

  // A pair read takes the banks of positions 2p and 2p + 1, which always differ
  assign pair_low_pos  = {pair_index, 1'b0};
  assign pair_high_pos = {pair_index, 1'b1};

  always_ff @(posedge clk) begin
    if (pair_read) begin
      pair_low_bank_q  <= POS_BANK[pair_low_pos];
      pair_high_bank_q <= POS_BANK[pair_high_pos];
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic                   raw_hit;
    logic                   low_hit;
    logic                   high_hit;
    logic                   we;
    logic [BANK_ADDR_W-1:0] waddr;
    logic [ AXI_DATA_W-1:0] wdata;
    logic                   pair_low_hit;
    logic                   re;
    logic [BANK_ADDR_W-1:0] raddr;

    // Steer a 16-bit beat or one half of a block to this bank
    assign raw_hit  = raw_valid && (POS_BANK[raw_pos] == BANK_W'(k));
    assign low_hit  = block_valid && (POS_BANK[low_pos] == BANK_W'(k));
    assign high_hit = block_valid && (POS_BANK[high_pos] == BANK_W'(k));
    assign we       = raw_hit || low_hit || high_hit;

    always_comb begin
      if (raw_hit) begin
        waddr = {raw_slot, POS_ROW[raw_pos]};
        wdata = raw_data;
      end else if (low_hit) begin
        waddr = {block_slot, POS_ROW[low_pos]};
        wdata = low_data;
      end else begin
        waddr = {block_slot, POS_ROW[high_pos]};
        wdata = high_data;
      end
    end

    // Read a channel's beat, or one half of a pair
    assign pair_low_hit = (POS_BANK[pair_low_pos] == BANK_W'(k));
    assign re = (read && (read_bank == BANK_W'(k)))
             || (pair_read && (pair_low_hit || (POS_BANK[pair_high_pos] == BANK_W'(k))));
    assign raddr = !pair_read ? read_addr
                 : {pair_slot, pair_low_hit ? POS_ROW[pair_low_pos] : POS_ROW[pair_high_pos]};

    mrs_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(AXI_DATA_W)
    ) u_bank (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(bank_rdata[k])
    );
  end

  // Read zeros from the unused select, so that the mux never leaves the array
  for (genvar k = BANKS; k < SELECTS; k++) begin : g_spare
    assign bank_rdata[k] = '0;
  end

  assign read_data = bank_rdata[read_bank_q];
  assign pair_data = {bank_rdata[pair_high_bank_q], bank_rdata[pair_low_bank_q]};

endmodule
