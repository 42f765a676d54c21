// Tone weight table, one RAM per table set

module mrs_tone_weight
  import mrs_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
         mrs_tbl_if.unit            tbl,
  input  logic                      read,
  input  logic                      read_set,
  input  logic           [CH_W-1:0] read_index,
  output mrs_cplx16_t               weight
);

  localparam int unsigned SETS = 2;
  localparam int unsigned WORD_W = $bits(mrs_cplx16_t);

  logic              write;
  logic [WORD_W-1:0] rdata  [SETS];
  logic              read_q;
  logic              set_q;

  assign write = tbl.wr && (tbl.id == TBL_TONE_WEIGHT) && (tbl.index < TBL_INDEX_W'(N_CH));

  // The register block refuses writes to a set in use, so a write never meets
  // a read of its own set
  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic            write_here;
    logic            read_here;
    logic [CH_W-1:0] addr;

    assign write_here = write && (tbl.set == 1'(set));
    assign read_here  = read && (read_set == 1'(set));
    assign addr       = write_here ? CH_W'(tbl.index) : read_index;

    mrs_ram_1p #(
      .DEPTH(N_CH),
      .WIDTH(WORD_W)
    ) u_ram (
      .clk  (clk),
      .en   (write_here || read_here),
      .we   (write_here),
      .addr (addr),
      .wdata(tbl.data),
      .rdata(rdata[set])
    );
  end

  // Hold the word of the last read until the next line's read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    set_q <= read_set;
    if (read_q) begin
      weight <= rdata[set_q];
    end
  end

endmodule
