rtl/pkg/mrs_pkg.sv
rtl/if/mrs_wr_if.sv
rtl/pcw/mrs_pcw_ring.sv
dv/formal/ring/ring_formal.sv
dv/formal/ring/ring_sva.sv
dv/formal/ring/tb_ring_formal.sv
