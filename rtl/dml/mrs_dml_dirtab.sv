// CORDIC direction table

module mrs_dml_dirtab
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
#(
  parameter  logic        [TBL_ID_W-1:0] TABLE      = TBL_DIRECTION,
  parameter  int unsigned                VECTORS    = N_STEER,
  parameter  int unsigned                ELEMENTS   = ROW_LEN,
  parameter  int unsigned                WORD_ELEMS = ELEMENTS / 2,
  localparam int unsigned                VECTOR_W   = $clog2(VECTORS),
  localparam int unsigned                HALF_BITS  = (ELEMENTS > WORD_ELEMS) ? 1 : 0
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
         mrs_tbl_if.unit                                             tbl,
  input  logic                                                       rd_valid,
  input  logic           [  VECTOR_W-1:0]                            rd_index,
  output logic           [DIR_COPIES-1:0][        1:0][ELEMENTS-1:0] quad_bits,
  output logic           [DIR_COPIES-1:0][N_MICRO-1:0][ELEMENTS-1:0] dir_bits
);

  // Word index: vector, bit plane and, when a plane spans two words, the half
  logic                wr_dir;
  logic                wr_last;
  logic [ PLANE_W-1:0] wr_plane;
  logic [VECTOR_W-1:0] wr_vector;
  logic [ELEMENTS-1:0] wr_word;

  assign wr_dir    = tbl.wr && (tbl.id == TABLE);
  assign wr_plane  = tbl.index[HALF_BITS+:PLANE_W];
  assign wr_vector = tbl.index[HALF_BITS+PLANE_W+:VECTOR_W];

  if (HALF_BITS != 0) begin : g_pair
    logic [WORD_ELEMS-1:0] even_q;

    assign wr_last = tbl.index[0];
    assign wr_word = {tbl.data[WORD_ELEMS-1:0], even_q};

    // Hold the even word until its odd word arrives
    always_ff @(posedge clk) begin
      if (wr_dir && !wr_last) begin
        even_q <= tbl.data[WORD_ELEMS-1:0];
      end
    end
  end else begin : g_single
    assign wr_last = 1'b1;
    assign wr_word = tbl.data[ELEMENTS-1:0];
  end

  // Bank p is read p + 1 cycles after the quadrant banks. Every bank word is
  // registered in DIR_COPIES copies, to keep the macro off the CORDIC fan-out.
  logic                rd_valid_d[N_MICRO+1];
  logic [VECTOR_W-1:0] rd_index_d[N_MICRO+1];

  assign rd_valid_d[0] = rd_valid;
  assign rd_index_d[0] = rd_index;

  for (genvar d = 0; d < N_MICRO; d++) begin : g_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_valid_d[d+1] <= 1'b0;
      end else begin
        rd_valid_d[d+1] <= rd_valid_d[d];
      end
    end

    always_ff @(posedge clk) begin
      rd_index_d[d+1] <= rd_index_d[d];
    end
  end

  // One bank per bit plane
  for (genvar p = 0; p < DIR_PLANES; p++) begin : g_bank
    localparam int unsigned DELAY = (p < N_MICRO) ? p + 1 : 0;

    logic                wr_this;
    logic                en;
    logic [VECTOR_W-1:0] addr;
    logic [ELEMENTS-1:0] rdata;

    assign wr_this = wr_dir && wr_last && (wr_plane == PLANE_W'(p));
    assign en      = wr_this || rd_valid_d[DELAY];
    assign addr    = wr_this ? wr_vector : rd_index_d[DELAY];

    mrs_ram_1p #(
      .DEPTH(VECTORS),
      .WIDTH(ELEMENTS)
    ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (wr_this),
      .addr (addr),
      .wdata(wr_word),
      .rdata(rdata)
    );

    // Register one copy per rotator rail, so that each bit drives about 20
    // loads. The copies are kept, because synthesis joins equal registers.
    for (genvar c = 0; c < DIR_COPIES; c++) begin : g_copy
      (* keep *) logic [ELEMENTS-1:0] word_q;

      always_ff @(posedge clk) begin
        word_q <= rdata;
      end

      if (p < N_MICRO) begin : g_micro
        assign dir_bits[c][p] = word_q;
      end else begin : g_quad
        assign quad_bits[c][p-N_MICRO] = word_q;
      end
    end
  end

endmodule
