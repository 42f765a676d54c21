rtl/range_fft/mrs_range_fft_chk.sv
rtl/range_fft/mrs_range_fft_turn_chk.sv
rtl/range_fft/mrs_range_fft_pack_chk.sv
rtl/range_fft/mrs_range_fft_bind.sv
