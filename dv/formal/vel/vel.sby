[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top vel_formal mrs_pkg.sv mrs_cfg_if.sv mrs_stage_if.sv mrs_vel_if.sv mrs_vel_pkg.sv vel_stubs.sv mrs_vel_hyp.sv mrs_vel_score.sv mrs_vel_dilate.sv mrs_vel_kept.sv mrs_vel.sv vel_formal.sv
prep -top vel_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_vel_if.sv
rtl/vel/mrs_vel_pkg.sv
rtl/vel/mrs_vel_hyp.sv
rtl/vel/mrs_vel_score.sv
rtl/vel/mrs_vel_dilate.sv
rtl/vel/mrs_vel_kept.sv
rtl/vel/mrs_vel.sv
dv/formal/vel/vel_stubs.sv
dv/formal/vel/vel_formal.sv
