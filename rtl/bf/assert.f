rtl/bf/mrs_bf_chk.sv
rtl/bf/mrs_bf_bind.sv
