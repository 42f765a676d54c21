rtl/pkg/mrs_pkg.sv
rtl/if/mrs_hs_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_acq_if.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_tbl_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_apb_if.sv
rtl/common/mrs_reset_reg.sv
-f rtl/ctrl/ctrl.f
-f rtl/ctrl/assert.f
+incdir+dv/unit/ctrl
dv/unit/ctrl/tb_ctrl.sv
