[tasks]
full

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top snap_formal mrs_pkg.sv mrs_cfg_if.sv mrs_tbl_if.sv mrs_stage_if.sv mrs_rd_if.sv mrs_evt_if.sv mrs_hs_if.sv mrs_fifo.sv mrs_bfp_dec_mul.sv mrs_bfp_dec_round.sv mrs_bfp_dec.sv snap_stubs.sv mrs_snap_land.sv mrs_snap_out.sv mrs_snap.sv snap_formal.sv
prep -top snap_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_tbl_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_rd_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_hs_if.sv
rtl/common/mrs_fifo.sv
rtl/common/mrs_bfp_dec_mul.sv
rtl/common/mrs_bfp_dec_round.sv
rtl/common/mrs_bfp_dec.sv
rtl/snap/mrs_snap_land.sv
rtl/snap/mrs_snap_out.sv
rtl/snap/mrs_snap.sv
dv/formal/snap/snap_stubs.sv
dv/formal/snap/snap_formal.sv
