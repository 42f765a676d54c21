// Port guard harness under random stimulus

module tb_guard_formal
  import mrs_pkg::*;
;

  localparam int unsigned CYCLES = 50000;

  logic                  clk = 1'b0;
  logic                  block_reset;
  logic                  port_reset;
  logic                  ar_choice;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [ AXI_LEN_W-1:0] ar_len;
  logic                  aw_choice;
  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic                  w_valid;
  logic [AXI_DATA_W-1:0] w_data;
  logic                  arready;
  logic                  awready;
  logic                  wready;
  logic                  r_choice;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  b_choice;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  pick;

  always #5 clk = !clk;

  guard_formal u_harness (.*);

  // Random traffic with short bursts, slow phases and resets of both kinds
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      port_reset  = (cycle < 2) || ($urandom_range(19999) == 0);
      block_reset = $urandom_range(999) < 3;
      ar_choice   = $urandom_range(1);
      ar_id       = AXI_ID_W'($urandom);
      ar_addr     = {8'($urandom), 32'($urandom)};
      ar_len      = AXI_LEN_W'($urandom_range(3));
      aw_choice   = $urandom_range(1);
      aw_id       = AXI_ID_W'($urandom);
      aw_addr     = {8'($urandom), 32'($urandom)};
      aw_len      = ($urandom_range(7) == 0) ? AXI_LEN_W'($urandom) : AXI_LEN_W'($urandom_range(3));
      w_valid     = $urandom_range(3) != 0;
      w_data      = {8{32'($urandom)}};
      arready     = cycle[12] ? ($urandom_range(7) == 0) : ($urandom_range(1) == 0);
      awready     = $urandom_range(1);
      wready      = $urandom_range(3) != 0;
      r_choice    = $urandom_range(2) == 0;
      rid         = AXI_ID_W'($urandom);
      rdata       = {8{32'($urandom)}};
      rresp       = 2'($urandom);
      rlast       = $urandom_range(1);
      b_choice    = $urandom_range(2) == 0;
      bid         = AXI_ID_W'($urandom);
      bresp       = 2'($urandom);
      pick        = $urandom_range(3) == 0;
      if (cycle % 10000 == 0) $display("tb_guard_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_guard_formal: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

endmodule
