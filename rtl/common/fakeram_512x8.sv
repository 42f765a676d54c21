// fakeram_512x8 simulation model

// Synthesis and layout take the macro from its library instead. The model
// holds its output between reads, which the RAM wrappers do not rely on.
module fakeram_512x8 (
  input  logic       clk,
  input  logic       ce_in,
  input  logic       we_in,
  input  logic [8:0] addr_in,
  input  logic [7:0] wd_in,
  output logic [7:0] rd_out
);

  logic [7:0] mem[512];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
