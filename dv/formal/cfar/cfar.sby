[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top cfar_formal mrs_pkg.sv mrs_cfg_if.sv mrs_stage_if.sv mrs_nci_if.sv mrs_evt_if.sv mrs_vel_if.sv mrs_hs_if.sv mrs_fifo.sv mrs_ram_1p.sv mrs_ram_pad_read.sv cfar_stubs.sv mrs_cfar_select.sv mrs_cfar_list.sv mrs_cfar_vel.sv mrs_cfar.sv cfar_formal.sv
prep -top cfar_formal

[files]
build/formal/small/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_nci_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_vel_if.sv
rtl/if/mrs_hs_if.sv
rtl/common/mrs_fifo.sv
rtl/common/mrs_ram_1p.sv
rtl/common/mrs_ram_pad_read.sv
rtl/cfar/mrs_cfar_select.sv
rtl/cfar/mrs_cfar_list.sv
rtl/cfar/mrs_cfar_vel.sv
rtl/cfar/mrs_cfar.sv
dv/formal/cfar/cfar_stubs.sv
dv/formal/cfar/cfar_formal.sv
