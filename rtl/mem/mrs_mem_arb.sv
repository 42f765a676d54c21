// Round-robin arbiter

module mrs_mem_arb #(
  parameter int unsigned N = 2
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [N-1:0] request,
  input  logic         advance,
  output logic [N-1:0] select
);

  logic [N-1:0] after_q;
  logic [N-1:0] masked;

  // Prefer requesters after the last one served, then the lowest index
  assign masked = request & after_q;
  assign select = (masked != '0) ? (masked & (~masked + 1'b1)) : (request & (~request + 1'b1));

  // Remember who comes after the one served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_q <= '0;
    end else if (advance) begin
      after_q <= ~((select << 1) - 1'b1);
    end
  end

endmodule
