rtl/vel/mrs_vel.sv
