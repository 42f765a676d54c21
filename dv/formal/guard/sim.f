rtl/pkg/mrs_pkg.sv
rtl/if/mrs_axi_if.sv
rtl/common/mrs_fifo.sv
rtl/mem/mrs_mem_slice.sv
rtl/mem/mrs_mem_guard.sv
dv/formal/guard/guard_formal.sv
dv/formal/guard/guard_sva.sv
dv/formal/guard/tb_guard_formal.sv
