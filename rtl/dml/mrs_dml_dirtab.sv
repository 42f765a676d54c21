// CORDIC direction table

module mrs_dml_dirtab
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                                      clk,
  input  logic                                                      rst_n,
         mrs_tbl_if.unit                                            tbl,
  input  logic                                                      rd_valid,
  input  logic           [   STEER_W-1:0]                           rd_index,
  output logic           [DIR_COPIES-1:0][        1:0][ROW_LEN-1:0] quad_bits,
  output logic           [DIR_COPIES-1:0][N_MICRO-1:0][ROW_LEN-1:0] dir_bits
);

  localparam int unsigned HALF_W = ROW_LEN / 2;

  // Word index: vector, bit plane, half
  logic               wr_dir;
  logic               wr_half;
  logic [PLANE_W-1:0] wr_plane;
  logic [STEER_W-1:0] wr_vector;
  logic [ HALF_W-1:0] even_q;

  assign wr_dir    = tbl.wr && (tbl.id == TBL_DIRECTION);
  assign wr_half   = tbl.index[0];
  assign wr_plane  = tbl.index[PLANE_W:1];
  assign wr_vector = tbl.index[STEER_W+PLANE_W:PLANE_W+1];

  // Hold the even word until its odd word arrives
  always_ff @(posedge clk) begin
    if (wr_dir && !wr_half) begin
      even_q <= tbl.data;
    end
  end

  // Bank p is read p + 1 cycles after the quadrant banks. Every bank word is
  // registered in DIR_COPIES copies, to keep the macro off the CORDIC fan-out.
  logic               rd_valid_d[N_MICRO+1];
  logic [STEER_W-1:0] rd_index_d[N_MICRO+1];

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

    logic               wr_this;
    logic               en;
    logic [STEER_W-1:0] addr;
    logic [ROW_LEN-1:0] rdata;

    assign wr_this = wr_dir && wr_half && (wr_plane == PLANE_W'(p));
    assign en      = wr_this || rd_valid_d[DELAY];
    assign addr    = wr_this ? wr_vector : rd_index_d[DELAY];

    mrs_ram_1p #(
      .DEPTH(N_STEER),
      .WIDTH(ROW_LEN)
    ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (wr_this),
      .addr (addr),
      .wdata({tbl.data, even_q}),
      .rdata(rdata)
    );

    // Register one copy per rotator rail, so that each bit drives about 20
    // loads. The copies are kept, because synthesis joins equal registers.
    for (genvar c = 0; c < DIR_COPIES; c++) begin : g_copy
      (* keep *) logic [ROW_LEN-1:0] word_q;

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
