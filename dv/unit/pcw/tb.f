rtl/pkg/mrs_pkg.sv
rtl/if/mrs_hs_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_wr_if.sv
rtl/common/mrs_fifo.sv
-f rtl/pcw/pcw.f
rtl/assert/mrs_fifo_chk.sv
rtl/assert/mrs_hs_chk.sv
rtl/assert/mrs_common_bind.sv
-f rtl/pcw/assert.f
dv/unit/pcw/tb_pcw.sv
