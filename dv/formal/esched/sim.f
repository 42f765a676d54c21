rtl/pkg/mrs_pkg.sv
rtl/dml/mrs_dml_pkg.sv
rtl/dmle/mrs_dmle_pkg.sv
rtl/if/mrs_tbl_if.sv
dv/formal/esched/esched_stubs.sv
rtl/dmle/mrs_dmle_pairs_sched.sv
rtl/dmle/mrs_dmle_prodstore.sv
rtl/dmle/mrs_dmle_pairtab.sv
rtl/dmle/mrs_dmle_pairs.sv
dv/formal/esched/esched_formal.sv
dv/formal/esched/esched_sva.sv
dv/formal/esched/tb_esched_formal.sv
