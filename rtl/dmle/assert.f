rtl/dmle/mrs_dmle_pairs_chk.sv
rtl/dmle/mrs_dmle_bind.sv
