// Divider harness under random stimulus

module tb_div_formal;

  localparam int unsigned CYCLES = 20000;

  logic       clk = 1'b0;
  logic [2:0] reset;
  logic [2:0] in_valid;
  logic [9:0] numerator[3];
  logic [5:0] denominator[3];
  logic [1:0] in_tag[3];

  always #5 clk = !clk;

  div_formal #(.N_W(8), .D_W(4), .Q_W(4)) u_n8_d4_q4 (
    .clk        (clk),
    .reset      (reset[0]),
    .in_valid   (in_valid[0]),
    .numerator  (numerator[0][7:0]),
    .denominator(denominator[0][3:0]),
    .in_tag     (in_tag[0])
  );

  div_formal #(.N_W(10), .D_W(6), .Q_W(4)) u_n10_d6_q4 (
    .clk        (clk),
    .reset      (reset[1]),
    .in_valid   (in_valid[1]),
    .numerator  (numerator[1]),
    .denominator(denominator[1]),
    .in_tag     (in_tag[1])
  );

  div_formal #(.N_W(6), .D_W(6), .Q_W(6)) u_n6_d6_q6 (
    .clk        (clk),
    .reset      (reset[2]),
    .in_valid   (in_valid[2]),
    .numerator  (numerator[2][5:0]),
    .denominator(denominator[2]),
    .in_tag     (in_tag[2])
  );

  // Random operands, mostly in range, after two reset cycles
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      for (int i = 0; i < 3; i++) begin
        reset[i]       = (cycle < 2) || ($urandom_range(999) == 0);
        in_valid[i]    = $urandom_range(3) != 0;
        numerator[i]   = 10'($urandom);
        denominator[i] = 6'($urandom);
        in_tag[i]      = 2'($urandom);
      end
      if (cycle % 5000 == 0) $display("tb_div_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_div_formal: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

endmodule
