[tasks]
prove

[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top esched_formal mrs_pkg.sv mrs_dml_pkg.sv mrs_dmle_pkg.sv mrs_tbl_if.sv esched_stubs.sv mrs_dmle_pairs_sched.sv mrs_dmle_prodstore.sv mrs_dmle_pairtab.sv mrs_dmle_pairs.sv esched_formal.sv
prep -top esched_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/dml/mrs_dml_pkg.sv
rtl/dmle/mrs_dmle_pkg.sv
rtl/if/mrs_tbl_if.sv
rtl/dmle/mrs_dmle_pairs_sched.sv
rtl/dmle/mrs_dmle_prodstore.sv
rtl/dmle/mrs_dmle_pairtab.sv
rtl/dmle/mrs_dmle_pairs.sv
dv/formal/esched/esched_stubs.sv
dv/formal/esched/esched_formal.sv
