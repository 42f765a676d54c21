rtl/vel/mrs_vel_pkg.sv
rtl/vel/mrs_vel_mul.sv
rtl/vel/mrs_vel_hyp.sv
rtl/vel/mrs_vel_score.sv
rtl/vel/mrs_vel_dilate.sv
rtl/vel/mrs_vel_kept.sv
rtl/vel/mrs_vel.sv
