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
rtl/cfar/mrs_cfar_chk.sv
rtl/cfar/mrs_cfar_vel_chk.sv
rtl/cfar/mrs_cfar_bind.sv
dv/formal/cfar/cfar_stubs.sv
dv/formal/cfar/cfar_formal.sv
dv/formal/cfar/cfar_sva.sv
dv/formal/cfar/tb_cfar_formal.sv
