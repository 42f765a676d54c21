rtl/vel/mrs_vel_chk.sv
rtl/vel/mrs_vel_bind.sv
