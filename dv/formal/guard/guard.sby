[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top guard_formal mrs_pkg.sv mrs_axi_if.sv mrs_fifo.sv mrs_mem_slice.sv mrs_mem_guard.sv guard_formal.sv
prep -top guard_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/if/mrs_axi_if.sv
rtl/common/mrs_fifo.sv
rtl/mem/mrs_mem_slice.sv
rtl/mem/mrs_mem_guard.sv
dv/formal/guard/guard_formal.sv
