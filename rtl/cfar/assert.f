rtl/cfar/mrs_cfar_chk.sv
rtl/cfar/mrs_cfar_vel_chk.sv
rtl/cfar/mrs_cfar_bind.sv
