rtl/snap/mrs_snap_chk.sv
rtl/snap/mrs_snap_ddm_chk.sv
rtl/snap/mrs_snap_vel_chk.sv
rtl/snap/mrs_snap_bind.sv
