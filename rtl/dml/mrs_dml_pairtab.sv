// Pair cross-term table, one bank per lane

module mrs_dml_pairtab
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,
         mrs_tbl_if.unit                               tbl,
  input  logic           [N_LANE-1:0]                  rd_en,
  input  logic           [N_LANE-1:0][PAIR_ADDR_W-1:0] rd_addr,
  output mrs_dml_pair_t  [N_LANE-1:0]                  rd_data
);

  localparam int unsigned HALF_W = 16;

  // Register the table write, so that the port decode and the macro enables
  // fall in separate cycles
  logic                   wr_q;
  logic [TBL_INDEX_W-1:0] index_q;
  logic [           31:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= tbl.wr && (tbl.id == TBL_PAIR);
    end
  end

  always_ff @(posedge clk) begin
    index_q <= tbl.index;
    data_q  <= tbl.data;
  end

  // Word index: entry 128 a + t, then the half
  logic                            wr_pair;
  logic                            wr_odd;
  logic          [    STEER_W-1:0] wr_row;
  logic          [   OFFSET_W-1:0] wr_offset;
  logic          [     LANE_W-1:0] wr_lane;
  logic          [PAIR_ADDR_W-1:0] wr_addr;
  logic          [           31:0] even_q;
  mrs_dml_pair_t                   wr_entry;

  assign wr_pair   = wr_q;
  assign wr_odd    = index_q[0];
  assign wr_offset = index_q[OFFSET_W:1];
  assign wr_row    = index_q[TBL_INDEX_W-1:OFFSET_W+1];
  assign wr_lane   = wr_row[LANE_W-1:0];
  assign wr_addr   = {wr_row[STEER_W-1:LANE_W], wr_offset};

  assign wr_entry.gain   = data_q[HALF_W-1:0];
  assign wr_entry.beta_q = even_q[31:HALF_W];
  assign wr_entry.beta_i = even_q[HALF_W-1:0];

  // Hold the even word until its odd word arrives
  always_ff @(posedge clk) begin
    if (wr_pair && !wr_odd) begin
      even_q <= data_q;
    end
  end

  for (genvar k = 0; k < N_LANE; k++) begin : g_bank
    logic wr_this;

    assign wr_this = wr_pair && wr_odd && (wr_lane == LANE_W'(k));

    mrs_ram_1p #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH($bits(mrs_dml_pair_t))
    ) u_ram (
      .clk  (clk),
      .en   (wr_this || rd_en[k]),
      .we   (wr_this),
      .addr (wr_this ? wr_addr : rd_addr[k]),
      .wdata(wr_entry),
      .rdata(rd_data[k])
    );
  end

endmodule
