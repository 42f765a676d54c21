// Range-cube SQNR testbench

module tb_chain_sqnr;

  tb_chain u_chain ();

endmodule
