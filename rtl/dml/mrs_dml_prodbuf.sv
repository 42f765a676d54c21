// Product buffer with two reads per cycle

module mrs_dml_prodbuf
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           wr_valid,
  input  logic          [DML_SLOT_W-1:0]                 wr_slot,
  input  logic          [   STEER_W-1:0]                 wr_index,
  input  mrs_dml_prod_t                                  wr_data,
  input  logic          [           1:0]                 rd_valid,
  input  logic          [           1:0][DML_SLOT_W-1:0] rd_slot,
  input  logic          [           1:0][   STEER_W-1:0] rd_index,
  output mrs_dml_prod_t [           1:0]                 rd_data
);

  // Bank by index bit 5: the two streams always differ there, because one
  // reads 96 entries behind the other.
  localparam int unsigned BANK_BIT = 5;

  logic [PROD_ADDR_W-1:0] wr_addr;
  logic [PROD_ADDR_W-1:0] rd_addr [2];

  assign wr_addr    = {wr_slot, wr_index[STEER_W-1:BANK_BIT+1], wr_index[BANK_BIT-1:0]};
  assign rd_addr[0] = {rd_slot[0], rd_index[0][STEER_W-1:BANK_BIT+1], rd_index[0][BANK_BIT-1:0]};
  assign rd_addr[1] = {rd_slot[1], rd_index[1][STEER_W-1:BANK_BIT+1], rd_index[1][BANK_BIT-1:0]};

  logic [1:0]    stream_bank_q;
  mrs_dml_prod_t bank_data[2];

  for (genvar z = 0; z < 2; z++) begin : g_bank
    logic                   re;
    logic [PROD_ADDR_W-1:0] raddr;
    logic                   we;

    assign we = wr_valid && (wr_index[BANK_BIT] == 1'(z));

    always_comb begin
      re    = 1'b0;
      raddr = rd_addr[0];
      if (rd_valid[0] && (rd_index[0][BANK_BIT] == 1'(z))) begin
        re = 1'b1;
      end else if (rd_valid[1] && (rd_index[1][BANK_BIT] == 1'(z))) begin
        re    = 1'b1;
        raddr = rd_addr[1];
      end
    end

    mrs_ram_1r1w #(
      .DEPTH(PROD_DEPTH),
      .WIDTH(PROD_W)
    ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(wr_addr),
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
