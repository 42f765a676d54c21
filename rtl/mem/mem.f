rtl/mem/mrs_mem_pkg.sv
rtl/mem/mrs_mem_arb.sv
rtl/mem/mrs_mem_agen.sv
rtl/mem/mrs_mem_rd_port.sv
rtl/mem/mrs_mem_wr_port.sv
rtl/mem/mrs_mem_wdata.sv
rtl/mem/mrs_mem_slice.sv
rtl/mem/mrs_mem_guard.sv
rtl/mem/mrs_mem_sig.sv
rtl/mem/mrs_mem.sv
