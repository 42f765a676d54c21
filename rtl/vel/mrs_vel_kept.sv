// Kept map of velocity disambiguation

module mrs_vel_kept
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Word writes of the dilation pass
  input logic                   wr_en,
  input logic [KEPT_ADDR_W-1:0] wr_addr,
  input logic [KEPT_WORD_W-1:0] wr_data,

  // Entry reads of the disambiguation pass, data KEPT_LATENCY cycles later
  input  logic                   rd_en,
  input  logic [KEPT_ADDR_W-1:0] rd_addr,
  input  logic [     LANE_W-1:0] rd_lane,
  output logic [      NCI_W-1:0] rd_data
);

  logic [     BANK_W-1:0] access_bank;
  logic [BANK_ADDR_W-1:0] access_word;
  logic                   bank_en     [BANKS];
  logic [KEPT_WORD_W-1:0] bank_rdata  [BANKS];

  // Writes and reads never meet, so one address serves both
  assign access_bank = wr_en ? wr_addr[KEPT_ADDR_W-1-:BANK_W] : rd_addr[KEPT_ADDR_W-1-:BANK_W];
  assign access_word = wr_en ? wr_addr[BANK_ADDR_W-1:0] : rd_addr[BANK_ADDR_W-1:0];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_en[b] = (wr_en || rd_en) && (access_bank == BANK_W'(b));

    mrs_ram_1p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(KEPT_WORD_W)
    ) u_bank (
      .clk  (clk),
      .en   (bank_en[b]),
      .we   (wr_en),
      .addr (access_word),
      .wdata(wr_data),
      .rdata(bank_rdata[b])
    );
  end

  // Pick the entry in two registered steps: bank and lane within a group, then the group
  logic [ BANK_W-1:0] bank_q;
  logic [ LANE_W-1:0] lane_q;
  logic [  NCI_W-1:0] group_q     [GROUPS];
  logic [GROUP_W-1:0] group_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= '0;
      lane_q <= '0;
    end else if (rd_en) begin
      bank_q <= rd_addr[KEPT_ADDR_W-1-:BANK_W];
      lane_q <= rd_lane;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [KEPT_WORD_W-1:0] member[GROUP_BANKS];
    logic [KEPT_WORD_W-1:0] word;

    for (genvar m = 0; m < GROUP_BANKS; m++) begin : g_member
      assign member[m] = bank_rdata[g*GROUP_BANKS+m];
    end

    assign word = member[bank_q[BANK_W-GROUP_W-1:0]];

    always_ff @(posedge clk) begin
      group_q[g] <= word[lane_q*NCI_W+:NCI_W];
    end
  end

  always_ff @(posedge clk) begin
    group_sel_q <= bank_q[BANK_W-1-:GROUP_W];
    rd_data     <= group_q[group_sel_q];
  end

endmodule
