[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top select_formal mrs_pkg.sv mrs_cfar_select.sv select_formal.sv
prep -top select_formal

[files]
build/formal/small/mrs_pkg.sv
rtl/cfar/mrs_cfar_select.sv
dv/formal/select/select_formal.sv
