// CFAR list harness under random stimulus

module tb_cfar_formal
  import mrs_pkg::*;
;

  localparam int unsigned CYCLES = 100000;
  localparam int unsigned CELLS = 6;

  logic                   clk = 1'b0;
  logic                   reset;
  logic                   start_choice;
  logic                   start_aborted;
  logic                   start_slot;
  logic                   angle_choice;
  logic                   det_ready;
  logic [      CELLS-1:0] hit_in;
  logic [CELLS*SNR_W-1:0] snr_in;
  int unsigned            stages;
  int unsigned            overflows;

  always #5 clk = !clk;

  cfar_formal u_harness (.*);

  // Count stages, and those that overflowed the list
  always @(posedge clk) begin
    if (u_harness.stage.done) begin
      stages <= stages + 1;
      if (u_harness.u_cfar.drops != '0) overflows <= overflows + 1;
    end
  end

  // Random maps with many hits, and SNR values that often tie in the top digits
  initial begin
    stages    = 0;
    overflows = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      reset         = (cycle < 2) || ($urandom_range(49999) == 0);
      start_choice  = $urandom_range(3) == 0;
      start_aborted = $urandom_range(15) == 0;
      start_slot    = $urandom_range(1);
      angle_choice  = $urandom_range(3) == 0;
      det_ready     = $urandom_range(2) != 0;
      for (int c = 0; c < CELLS; c++) begin
        hit_in[c]                = $urandom_range(3) != 0;
        snr_in[c*SNR_W+:SNR_W]   = $urandom_range(1) ? SNR_W'($urandom_range(3)) : SNR_W'($urandom);
      end
      if (cycle % 20000 == 0) begin
        $display("tb_cfar_formal: cycle %0d, %0d stages, %0d with drops", cycle, stages, overflows);
      end
      @(negedge clk);
    end
    $display("tb_cfar_formal: %0d cycles, %0d stages, %0d with drops, no assertion failed",
             CYCLES, stages, overflows);
    $finish;
  end

endmodule
