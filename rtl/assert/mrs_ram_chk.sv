// RAM address checker

module mrs_ram_chk #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned ADDR_W = 8
) (
  input logic              clk,
  input logic              read,
  input logic [ADDR_W-1:0] read_addr,
  input logic              write,
  input logic [ADDR_W-1:0] write_addr
);

  localparam int unsigned SETTLE = 4;

  // The wrappers have no reset, so the checks start a few cycles after time zero,
  // once the callers' reset has cleared their random start state
  int unsigned cycles;

  initial begin
    cycles = 0;
  end

  always @(posedge clk) begin
    if (cycles < SETTLE) begin
      cycles <= cycles + 1;
    end
  end

  // Addresses stay inside the array, also for a depth that is not a power of two
  a_read_in_range : assert property (@(posedge clk) disable iff (cycles < SETTLE)
    read |-> 32'(read_addr) < DEPTH);
  a_write_in_range : assert property (@(posedge clk) disable iff (cycles < SETTLE)
    write |-> 32'(write_addr) < DEPTH);

endmodule
