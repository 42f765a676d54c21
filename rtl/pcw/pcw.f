rtl/pcw/mrs_pcw_ring.sv
rtl/pcw/mrs_pcw_coal.sv
rtl/pcw/mrs_pcw.sv
