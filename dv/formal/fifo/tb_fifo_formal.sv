// FIFO harness under random stimulus

module tb_fifo_formal;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_ONE_IN = 700;

  logic       clk = 1'b0;
  logic [2:0] reset;
  logic [2:0] in_valid;
  logic [3:0] in_data[3];
  logic [2:0] out_ready;
  logic [2:0] pick;

  always #5 clk = !clk;

  fifo_formal #(.DEPTH(1)) u_depth1 (
    .clk      (clk),
    .reset    (reset[0]),
    .in_valid (in_valid[0]),
    .in_data  (in_data[0]),
    .out_ready(out_ready[0]),
    .pick     (pick[0])
  );

  fifo_formal #(.DEPTH(3)) u_depth3 (
    .clk      (clk),
    .reset    (reset[1]),
    .in_valid (in_valid[1]),
    .in_data  (in_data[1]),
    .out_ready(out_ready[1]),
    .pick     (pick[1])
  );

  fifo_formal #(.DEPTH(4)) u_depth4 (
    .clk      (clk),
    .reset    (reset[2]),
    .in_valid (in_valid[2]),
    .in_data  (in_data[2]),
    .out_ready(out_ready[2]),
    .pick     (pick[2])
  );

  // Drive every input at random between clock edges, after two reset cycles
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      for (int i = 0; i < 3; i++) begin
        reset[i]     = (cycle < 2) || ($urandom_range(RESET_ONE_IN - 1) == 0);
        in_valid[i]  = $urandom_range(1);
        in_data[i]   = 4'($urandom);
        out_ready[i] = ($urandom_range(3) != 0) ^ (cycle[10] && i == 1);
        pick[i]      = ($urandom_range(7) == 0);
      end
      if (cycle % 5000 == 0) $display("tb_fifo_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_fifo_formal: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

endmodule
