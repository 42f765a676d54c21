// NCI map banked by range row

module mrs_cfar_map
  import mrs_pkg::*;
#(
  localparam int unsigned REACH = 11,
  localparam int unsigned ROLES = 2 * REACH + 1,
  localparam int unsigned BANKS = 32,
  localparam int unsigned BANK_W = 5,
  localparam int unsigned GROUP_W = RANGE_W - BANK_W,
  localparam int unsigned BANK_DEPTH = (N_RANGE_MAX / BANKS) * N_DOPPLER,
  localparam int unsigned BANK_ADDR_W = GROUP_W + DOPPLER_W,
  localparam int unsigned ROWS_W = RANGE_W + 1
) (
  input logic clk,
  input logic rst_n,

  // Doppler write port
  input logic                  wr,
  input logic [NCI_ADDR_W-1:0] wr_addr,
  input logic [     NCI_W-1:0] wr_data,

  // Window read: centre row at rd_col, others behind it
  input logic                 rd_valid,
  input logic [  RANGE_W-1:0] rd_row,
  input logic [DOPPLER_W-1:0] rd_col,
  input logic [   ROWS_W-1:0] n_range,

  // Rows rd_row - REACH to rd_row + REACH, two cycles later
  output logic [NCI_W-1:0] role_data[ROLES]
);

  logic [     BANK_W-1:0] wr_bank;
  logic [BANK_ADDR_W-1:0] wr_bank_addr;
  logic [  DOPPLER_W-1:0] col_near;
  logic [  DOPPLER_W-1:0] col_far;
  logic                   bank_en      [BANKS];
  logic                   bank_we      [BANKS];
  logic [BANK_ADDR_W-1:0] bank_addr    [BANKS];
  logic [      NCI_W-1:0] bank_rdata   [BANKS];
  logic [     BANK_W-1:0] rotate_q;

  localparam logic signed [BANK_W-1:0] REACH_HIGH = BANK_W'(REACH);
  localparam logic signed [BANK_W-1:0] REACH_LOW = -REACH_HIGH;

  // Split the write address into bank and word
  assign wr_bank      = wr_addr[DOPPLER_W+:BANK_W];
  assign wr_bank_addr = {wr_addr[DOPPLER_W+BANK_W+:GROUP_W], wr_addr[DOPPLER_W-1:0]};

  // Columns of the neighbour rows and of the range arm
  assign col_near     = rd_col - DOPPLER_W'(REACH - 1);
  assign col_far      = rd_col - DOPPLER_W'(REACH);

  // Bank addresses; bank b holds the rows with b in their low bits
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic signed [   BANK_W-1:0] offset;
    logic signed [          9:0] row;
    logic                        in_reach;
    logic                        in_map;
    logic        [DOPPLER_W-1:0] col;

    assign offset   = BANK_W'(b) - rd_row[BANK_W-1:0];
    assign row      = $signed({2'b00, rd_row}) + 10'(signed'(offset));
    assign in_reach = (offset >= REACH_LOW) && (offset <= REACH_HIGH);
    assign in_map   = (row >= 10'sd0) && (row < $signed({1'b0, n_range}));

    always_comb begin
      if (offset == '0) begin
        col = rd_col;
      end else if ((offset == BANK_W'(1)) || (offset == -BANK_W'(1))) begin
        col = col_near;
      end else begin
        col = col_far;
      end
    end

    // Writes win; a write never meets a pass
    always_comb begin
      if (wr && (wr_bank == BANK_W'(b))) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = wr_bank_addr;
      end else begin
        bank_en[b]   = rd_valid && in_reach && in_map;
        bank_we[b]   = 1'b0;
        bank_addr[b] = {row[BANK_W+:GROUP_W], col};
      end
    end

    mrs_ram_1p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(NCI_W)
    ) u_bank (
      .clk  (clk),
      .en   (bank_en[b]),
      .we   (bank_we[b]),
      .addr (bank_addr[b]),
      .wdata(wr_data),
      .rdata(bank_rdata[b])
    );
  end

  // Rotate banks into window rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= rd_row[BANK_W-1:0] - BANK_W'(REACH);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROLES; i++) begin
      role_data[i] <= bank_rdata[BANK_W'(rotate_q+BANK_W'(i))];
    end
  end

endmodule
