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

  localparam int unsigned GROUP_ADDR_W = KEPT_ADDR_W - GROUP_W;
  localparam int unsigned GROUP_DEPTH = GROUP_BANKS * BANK_DEPTH;

  logic [     GROUP_W-1:0] access_group;
  logic [GROUP_ADDR_W-1:0] access_word;
  logic                    group_en     [GROUPS];
  logic [ KEPT_WORD_W-1:0] group_rdata  [GROUPS];

  // Writes and reads never meet, so one address serves both
  assign access_group = wr_en ? wr_addr[KEPT_ADDR_W-1-:GROUP_W] : rd_addr[KEPT_ADDR_W-1-:GROUP_W];
  assign access_word  = wr_en ? wr_addr[GROUP_ADDR_W-1:0] : rd_addr[GROUP_ADDR_W-1:0];

  // Four groups of eight macros; each wrapper picks its bank on the cycle of the data
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_en[g] = (wr_en || rd_en) && (access_group == GROUP_W'(g));

    mrs_ram_1p #(
      .DEPTH(GROUP_DEPTH),
      .WIDTH(KEPT_WORD_W)
    ) u_group (
      .clk  (clk),
      .en   (group_en[g]),
      .we   (wr_en),
      .addr (access_word),
      .wdata(wr_data),
      .rdata(group_rdata[g])
    );
  end

  // Pick the entry in two registered steps: the lane of each group, then the group
  logic [ LANE_W-1:0] lane_q;
  logic [GROUP_W-1:0] group_q;
  logic [  NCI_W-1:0] entry_q   [GROUPS];
  logic [GROUP_W-1:0] entry_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_q  <= '0;
      group_q <= '0;
    end else if (rd_en) begin
      lane_q  <= rd_lane;
      group_q <= rd_addr[KEPT_ADDR_W-1-:GROUP_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      entry_q[g] <= group_rdata[g][lane_q*NCI_W+:NCI_W];
    end
    entry_sel_q <= group_q;
    rd_data     <= entry_q[entry_sel_q];
  end

endmodule
