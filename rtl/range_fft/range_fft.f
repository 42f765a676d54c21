rtl/range_fft/mrs_range_fft_twiddle_rom.sv
rtl/range_fft/mrs_range_fft_scale.sv
rtl/range_fft/mrs_range_fft_delay.sv
rtl/range_fft/mrs_range_fft_bf.sv
rtl/range_fft/mrs_range_fft_twiddle.sv
rtl/range_fft/mrs_range_fft_window.sv
rtl/range_fft/mrs_range_fft_core.sv
rtl/range_fft/mrs_range_fft_pack.sv
rtl/range_fft/mrs_range_fft_turn.sv
rtl/range_fft/mrs_range_fft.sv
