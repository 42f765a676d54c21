// Ring writer harness under random stimulus

module tb_ring_formal;

  localparam int unsigned CYCLES = 50000;

  logic       clk = 1'b0;
  logic       reset;
  logic [4:0] size_choice;
  logic       entry_choice;
  logic [7:0] entry_in;
  logic       summary_in;
  logic [2:0] tail_step;
  logic       req_ready;
  logic       data_ready;
  logic       rsp_choice;
  logic       rsp_error;
  logic       pick;

  always #5 clk = !clk;

  ring_formal u_harness (.*);

  // Drive random traffic, with software consuming in bursts so that the ring fills at times
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      reset        = (cycle < 2) || ($urandom_range(9999) == 0);
      size_choice  = 5'($urandom_range(20));
      entry_choice = $urandom_range(3) != 0;
      entry_in     = 8'($urandom);
      summary_in   = $urandom_range(15) == 0;
      tail_step    = cycle[9] ? 3'($urandom_range(2)) : '0;
      req_ready    = $urandom_range(3) != 0;
      data_ready   = $urandom_range(3) != 0;
      rsp_choice   = $urandom_range(1);
      rsp_error    = $urandom_range(15) == 0;
      pick         = $urandom_range(3) == 0;
      if (cycle % 10000 == 0) $display("tb_ring_formal: cycle %0d, head %0d", cycle, u_harness.head);
      @(negedge clk);
    end
    $display("tb_ring_formal: %0d cycles, head %0d, no assertion failed", CYCLES, u_harness.head);
    $finish;
  end

endmodule
