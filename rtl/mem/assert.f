rtl/mem/mrs_mem_axi_chk.sv
rtl/mem/mrs_mem_chk.sv
rtl/mem/mrs_mem_agen_chk.sv
rtl/mem/mrs_mem_rd_port_chk.sv
rtl/mem/mrs_mem_wr_port_chk.sv
rtl/mem/mrs_mem_guard_chk.sv
rtl/mem/mrs_mem_arb_chk.sv
rtl/mem/mrs_mem_sig_chk.sv
rtl/mem/mrs_mem_bind.sv
