// Range FFT feedback delay

module mrs_range_fft_delay #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 51
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             en,
  input  logic [WIDTH-1:0] in_data,
  output logic [WIDTH-1:0] out_data
);

  // The output is registered and equals the input of DEPTH enabled cycles
  // before. The store is read one address ahead of the write, so that its read
  // register is the last delay element.
  if (DEPTH > 1) begin : g_store
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] write_addr;
    logic [ADDR_W-1:0] read_addr;

    assign read_addr = (write_addr == ADDR_W'(DEPTH - 1)) ? '0 : write_addr + 1'b1;

    // Advance the write address
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_addr <= '0;
      end else if (en) begin
        write_addr <= read_addr;
      end
    end

    mrs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_store (
      .clk  (clk),
      .we   (en),
      .waddr(write_addr),
      .wdata(in_data),
      .re   (en),
      .raddr(read_addr),
      .rdata(out_data)
    );
  end else begin : g_register
    logic unused_reset;

    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (en) begin
        out_data <= in_data;
      end
    end
  end

endmodule
