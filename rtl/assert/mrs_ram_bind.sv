// Checker binds for the RAM wrappers

bind mrs_ram_1r1w mrs_ram_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_ram_chk (
  .clk       (clk),
  .read      (re),
  .read_addr (raddr),
  .write     (we),
  .write_addr(waddr)
);

bind mrs_ram_1p mrs_ram_chk #(
  .DEPTH (DEPTH),
  .ADDR_W(ADDR_W)
) u_ram_chk (
  .clk       (clk),
  .read      (en && !we),
  .read_addr (addr),
  .write     (en && we),
  .write_addr(addr)
);
