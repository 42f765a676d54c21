// Elevation pair table, one bank per lane

module mrs_dmle_pairtab
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                                   clk,
  input  logic                                                   rst_n,
         mrs_tbl_if.unit                                         tbl,
  input  logic           [EL_LANES-1:0]                          rd_en,
  input  logic           [EL_LANES-1:0][EL_PAIR_BANK_ADDR_W-1:0] rd_addr,
  output mrs_dmle_pair_t [EL_LANES-1:0]                          rd_data
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned WORD_INDEX_W = $clog2(EL_PAIR_WORDS);

  // Register the table write, so that the port decode and the macro enables
  // fall in separate cycles
  logic                   wr_q;
  logic [TBL_INDEX_W-1:0] index_q;
  logic [           31:0] data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= tbl.wr && (tbl.id == TBL_EL_PAIR);
    end
  end

  always_ff @(posedge clk) begin
    index_q <= tbl.index;
    data_q  <= tbl.data;
  end

  // Split the word index of entry 32 a + t into row, offset and word
  logic                                     wr_odd;
  logic           [         EL_STEER_W-1:0] wr_row;
  logic           [        EL_OFFSET_W-1:0] wr_offset;
  logic           [          EL_LANE_W-1:0] wr_lane;
  logic           [EL_PAIR_BANK_ADDR_W-1:0] wr_addr;
  logic           [                   31:0] even_q;
  mrs_dmle_pair_t                           wr_entry;

  assign wr_odd    = index_q[0];
  assign wr_offset = index_q[EL_OFFSET_W:1];
  assign wr_row    = index_q[WORD_INDEX_W-1:EL_OFFSET_W+1];
  assign wr_lane   = wr_row[EL_LANE_W-1:0];
  assign wr_addr   = {wr_row[EL_STEER_W-1:EL_LANE_W], wr_offset};

  assign wr_entry.gain   = data_q[EL_GAIN_W-1:0];
  assign wr_entry.beta_q = even_q[31:HALF_W];
  assign wr_entry.beta_i = even_q[HALF_W-1:0];

  // Hold the even word until its odd word arrives
  always_ff @(posedge clk) begin
    if (wr_q && !wr_odd) begin
      even_q <= data_q;
    end
  end

  // Banks of one macro word per entry, the upper bits written as zero
  logic [EL_ENTRY_W-1:0] wr_word;

  assign wr_word = EL_ENTRY_W'(wr_entry);

  for (genvar k = 0; k < EL_LANES; k++) begin : g_bank
    logic                  wr_bank;
    logic [EL_ENTRY_W-1:0] rd_word;
    logic                  unused_pad;

    assign wr_bank    = wr_q && wr_odd && (wr_lane == EL_LANE_W'(k));
    assign rd_data[k] = rd_word[$bits(mrs_dmle_pair_t)-1:0];
    assign unused_pad = &{1'b0, rd_word[EL_ENTRY_W-1:$bits(mrs_dmle_pair_t)]};

    mrs_ram_1p #(
      .DEPTH(EL_PAIR_BANK_DEPTH),
      .WIDTH(EL_ENTRY_W)
    ) u_ram (
      .clk  (clk),
      .en   (wr_bank || rd_en[k]),
      .we   (wr_bank),
      .addr (wr_bank ? wr_addr : rd_addr[k]),
      .wdata(wr_word),
      .rdata(rd_word)
    );
  end

  // The register block refuses words past the end of the table
  logic unused_index;

  assign unused_index = &{1'b0, index_q[TBL_INDEX_W-1:WORD_INDEX_W]};

endmodule
