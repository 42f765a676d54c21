// Elevation product store

module mrs_dmle_prodstore
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           wr_valid,
  input  logic                                           wr_half,
  input  logic          [EL_STEER_W-1:0]                 wr_index,
  input  mrs_dml_prod_t                                  wr_data,
  input  logic          [           1:0]                 rd_valid,
  input  logic          [           1:0]                 rd_half,
  input  logic          [           1:0][EL_STEER_W-1:0] rd_index,
  output mrs_dml_prod_t [           1:0]                 rd_data
);

  // Bank by index bit 3. Two streams overlap only while the later one reads
  // 24 to 31 products behind the earlier, so they always differ in that bit.
  localparam int unsigned BANK_BIT = 3;


  logic          [EL_PROD_ADDR_W-1:0] waddr;
  logic          [EL_PROD_ADDR_W-1:0] stream_addr   [2];
  logic          [               1:0] stream_bank_q;
  mrs_dml_prod_t                      bank_data     [2];

  // Drop the bank bit from each address
  assign waddr = {wr_half, wr_index[EL_STEER_W-1:BANK_BIT+1], wr_index[BANK_BIT-1:0]};

  for (genvar p = 0; p < 2; p++) begin : g_stream
    assign stream_addr[p] = {
      rd_half[p], rd_index[p][EL_STEER_W-1:BANK_BIT+1], rd_index[p][BANK_BIT-1:0]
    };
  end

  for (genvar z = 0; z < 2; z++) begin : g_bank
    logic                      we;
    logic                      re;
    logic [EL_PROD_ADDR_W-1:0] raddr;

    assign we = wr_valid && (wr_index[BANK_BIT] == 1'(z));

    // Pick the stream that reads this bank
    always_comb begin
      re    = 1'b0;
      raddr = stream_addr[0];
      if (rd_valid[0] && (rd_index[0][BANK_BIT] == 1'(z))) begin
        re = 1'b1;
      end else if (rd_valid[1] && (rd_index[1][BANK_BIT] == 1'(z))) begin
        re    = 1'b1;
        raddr = stream_addr[1];
      end
    end

    mrs_ram_1r1w #(
      .DEPTH(EL_PROD_DEPTH),
      .WIDTH($bits(mrs_dml_prod_t))
    ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wr_data),
      .re   (re),
      .raddr(raddr),
      .rdata(bank_data[z])
    );
  end

  // Route bank outputs back to the streams
  always_ff @(posedge clk) begin
    stream_bank_q[0] <= rd_index[0][BANK_BIT];
    stream_bank_q[1] <= rd_index[1][BANK_BIT];
  end

  always_ff @(posedge clk) begin
    rd_data[0] <= bank_data[stream_bank_q[0]];
    rd_data[1] <= bank_data[stream_bank_q[1]];
  end

endmodule
