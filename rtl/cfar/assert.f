rtl/cfar/mrs_cfar_chk.sv
rtl/cfar/mrs_cfar_bind.sv
