rtl/snap/mrs_snap_cal.sv
rtl/snap/mrs_snap_land.sv
rtl/snap/mrs_snap_ddm_twiddle.sv
rtl/snap/mrs_snap_ddm_acc.sv
rtl/snap/mrs_snap_ddm_round.sv
rtl/snap/mrs_snap_ddm_lane.sv
rtl/snap/mrs_snap_ddm_row.sv
rtl/snap/mrs_snap_ddm_power.sv
rtl/snap/mrs_snap_ddm_pick.sv
rtl/snap/mrs_snap_ddm.sv
rtl/snap/mrs_snap_vel_rom.sv
rtl/snap/mrs_snap_vel_sine.sv
rtl/snap/mrs_snap_vel.sv
rtl/snap/mrs_snap_out.sv
rtl/snap/mrs_snap.sv
