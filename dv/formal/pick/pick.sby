[tasks]
m4

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top pick_formal mrs_pkg.sv mrs_snap_ddm_acc.sv mrs_snap_ddm_pick.sv pick_formal.sv
prep -top pick_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/snap/mrs_snap_ddm_acc.sv
rtl/snap/mrs_snap_ddm_pick.sv
dv/formal/pick/pick_formal.sv
