// BFP harness under every component and random pairs

module tb_bfp_formal;

  localparam int unsigned SWEEP = 65536;
  localparam int unsigned CYCLES = 40000;

  logic               clk = 1'b0;
  logic signed [15:0] component  [2];

  always #5 clk = !clk;

  bfp_formal u_bfp (
    .clk      (clk),
    .component(component)
  );

  // Every value beside a smaller random one, then pairs of random size
  initial begin
    int size;
    for (int value = 0; value < SWEEP; value++) begin
      component[0] = 16'(value);
      component[1] = 16'($signed(16'($urandom)) >>> $urandom_range(15));
      if (value % 16384 == 0) $display("tb_bfp_formal: sweep at %0d", value);
      @(negedge clk);
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      size = $urandom_range(15);
      component[0] = 16'($signed(16'($urandom)) >>> size);
      component[1] = 16'($signed(16'($urandom)) >>> size);
      if (cycle % 10000 == 0) $display("tb_bfp_formal: random pair %0d", cycle);
      @(negedge clk);
    end
    $display("tb_bfp_formal: %0d cycles, no assertion failed", SWEEP + CYCLES);
    $finish;
  end

endmodule
