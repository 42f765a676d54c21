// Block reset register

module mrs_reset_reg #(
  parameter int unsigned COPIES = 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              axi_rst_n,
  output logic [COPIES-1:0] unit_rst_n
);

  // Both inputs come from reset synchronizers in the SoC, so this register
  // only retimes a reset that is already synchronous to clk. It is not a
  // synchronizer. One copy per unit keeps each copy's fan-out local.
  always_ff @(posedge clk) begin
    unit_rst_n <= {COPIES{rst_n && axi_rst_n}};
  end

endmodule
