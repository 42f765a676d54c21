rtl/pcw/mrs_pcw_ring_chk.sv
rtl/pcw/mrs_pcw_chk.sv
rtl/pcw/mrs_pcw_bind.sv
