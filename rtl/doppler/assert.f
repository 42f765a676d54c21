rtl/doppler/mrs_doppler_chk.sv
rtl/doppler/mrs_doppler_bind.sv
