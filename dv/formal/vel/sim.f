rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_vel_if.sv
rtl/common/fakeram_256x64.sv
rtl/common/mrs_ram_pad_read.sv
rtl/common/mrs_ram_1p.sv
rtl/common/mrs_ram_1r1w.sv
rtl/assert/mrs_hs_chk.sv
rtl/vel/mrs_vel_pkg.sv
rtl/vel/mrs_vel_mul.sv
rtl/vel/mrs_vel_hyp.sv
rtl/vel/mrs_vel_score.sv
rtl/vel/mrs_vel_dilate.sv
rtl/vel/mrs_vel_kept.sv
rtl/vel/mrs_vel.sv
rtl/vel/mrs_vel_chk.sv
rtl/vel/mrs_vel_bind.sv
dv/formal/vel/vel_formal.sv
dv/formal/vel/vel_sva.sv
dv/formal/vel/tb_vel_formal.sv
