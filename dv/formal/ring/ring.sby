[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ring_formal mrs_pkg.sv mrs_wr_if.sv mrs_pcw_ring.sv ring_formal.sv
prep -top ring_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/if/mrs_wr_if.sv
rtl/pcw/mrs_pcw_ring.sv
dv/formal/ring/ring_formal.sv
