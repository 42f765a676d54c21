rtl/tone/mrs_tone_chk.sv
rtl/tone/mrs_tone_bind.sv
