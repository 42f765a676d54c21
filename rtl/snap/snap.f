rtl/snap/mrs_snap_cal.sv
rtl/snap/mrs_snap_land.sv
rtl/snap/mrs_snap.sv
