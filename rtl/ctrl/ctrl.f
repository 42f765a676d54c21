rtl/ctrl/mrs_ctrl_pkg.sv
rtl/ctrl/mrs_ctrl_pending.sv
rtl/ctrl/mrs_ctrl_regs.sv
rtl/ctrl/mrs_ctrl_seq.sv
rtl/ctrl/mrs_ctrl_counter.sv
rtl/ctrl/mrs_ctrl_stat.sv
rtl/ctrl/mrs_ctrl.sv
