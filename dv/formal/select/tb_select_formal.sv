// CFAR overflow selection harness under random stimulus

module tb_select_formal
  import mrs_pkg::*;
;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned CELLS = 6;

  logic                   clk = 1'b0;
  logic                   reset;
  logic                   start_choice;
  logic                   cell_choice;
  logic [      CELLS-1:0] hit_in;
  logic [CELLS*SNR_W-1:0] snr_in;
  int unsigned            selections;

  always #5 clk = !clk;

  select_formal u_harness (.*);

  // Count the selections that reach their last walk
  always @(posedge clk) begin
    if (u_harness.walk_done && (u_harness.pass_q == 3'd5)) selections <= selections + 1;
  end

  // Drive maps with many hits and SNR values that often share their top digits
  initial begin
    selections = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      reset        = (cycle < 2) || ($urandom_range(99999) == 0);
      start_choice = $urandom_range(1);
      cell_choice  = $urandom_range(3) != 0;
      for (int c = 0; c < CELLS; c++) begin
        hit_in[c]              = $urandom_range(4) != 0;
        snr_in[c*SNR_W+:SNR_W] = $urandom_range(1) ? SNR_W'($urandom_range(3)) : SNR_W'($urandom);
      end
      if (cycle % 50000 == 0) $display("tb_select_formal: cycle %0d, %0d selections", cycle, selections);
      @(negedge clk);
    end
    $display("tb_select_formal: %0d cycles, %0d selections, no assertion failed", CYCLES, selections);
    $finish;
  end

endmodule
