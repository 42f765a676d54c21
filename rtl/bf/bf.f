rtl/bf/mrs_bf_twiddle.sv
rtl/bf/mrs_bf_sdf_stage.sv
rtl/bf/mrs_bf_fft.sv
rtl/bf/mrs_bf_power.sv
rtl/bf/mrs_bf_azimuth.sv
rtl/bf/mrs_bf_snr.sv
rtl/bf/mrs_bf_elev.sv
rtl/bf/mrs_bf.sv
