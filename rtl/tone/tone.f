rtl/tone/mrs_tone_gen.sv
rtl/tone/mrs_tone_phase.sv
rtl/tone/mrs_tone_sine.sv
rtl/tone/mrs_tone_weight.sv
rtl/tone/mrs_tone_noise.sv
rtl/tone/mrs_tone.sv
