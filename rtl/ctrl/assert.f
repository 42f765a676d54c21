rtl/ctrl/mrs_ctrl_seq_chk.sv
rtl/ctrl/mrs_ctrl_regs_chk.sv
rtl/ctrl/mrs_ctrl_counter_chk.sv
rtl/ctrl/mrs_ctrl_stat_chk.sv
rtl/ctrl/mrs_ctrl_stt_chk.sv
rtl/ctrl/mrs_ctrl_bind.sv
