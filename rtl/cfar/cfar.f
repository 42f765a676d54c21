rtl/cfar/mrs_cfar_decode.sv
rtl/cfar/mrs_cfar_popcount.sv
rtl/cfar/mrs_cfar_csa.sv
rtl/cfar/mrs_cfar_mul.sv
rtl/cfar/mrs_cfar_scan.sv
rtl/cfar/mrs_cfar_map.sv
rtl/cfar/mrs_cfar_window.sv
rtl/cfar/mrs_cfar_ca.sv
rtl/cfar/mrs_cfar_os.sv
rtl/cfar/mrs_cfar_detect.sv
rtl/cfar/mrs_cfar_select.sv
rtl/cfar/mrs_cfar_list.sv
rtl/cfar/mrs_cfar_vel.sv
rtl/cfar/mrs_cfar.sv
