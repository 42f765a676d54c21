rtl/dmle/mrs_dmle_pkg.sv
rtl/dmle/mrs_dmle_load.sv
rtl/dmle/mrs_dmle_pairs_sched.sv
rtl/dmle/mrs_dmle_prodstore.sv
rtl/dmle/mrs_dmle_pairtab.sv
rtl/dmle/mrs_dmle_lane.sv
rtl/dmle/mrs_dmle_best.sv
rtl/dmle/mrs_dmle_pairs.sv
rtl/dmle/mrs_dmle.sv
