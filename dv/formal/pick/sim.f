rtl/pkg/mrs_pkg.sv
rtl/snap/mrs_snap_ddm_acc.sv
rtl/snap/mrs_snap_ddm_pick.sv
dv/formal/pick/pick_formal.sv
dv/formal/pick/pick_sva.sv
dv/formal/pick/tb_pick_formal.sv
