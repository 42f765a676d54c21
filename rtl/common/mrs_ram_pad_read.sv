// Padded read of a flip-flop array

module mrs_ram_pad_read #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic [ WIDTH-1:0] mem [DEPTH],
  input  logic [ADDR_W-1:0] addr,
  output logic [ WIDTH-1:0] word
);

  // Read zeros past the last word of a depth that is not a power of two, so that
  // the netlist never depends on a read outside the array
  if (DEPTH == 2 ** ADDR_W) begin : g_full
    assign word = mem[addr];
  end else begin : g_partial
    logic [WIDTH-1:0] words[2**ADDR_W];

    for (genvar i = 0; i < 2 ** ADDR_W; i++) begin : g_word
      if (i < DEPTH) begin : g_used
        assign words[i] = mem[i];
      end else begin : g_spare
        assign words[i] = '0;
      end
    end

    assign word = words[addr];
  end

endmodule
