build/formal/small/mrs_pkg.sv
rtl/cfar/mrs_cfar_select.sv
dv/formal/select/select_formal.sv
dv/formal/select/select_sva.sv
dv/formal/select/tb_select_formal.sv
