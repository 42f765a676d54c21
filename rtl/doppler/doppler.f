rtl/doppler/mrs_doppler_pkg.sv
rtl/doppler/mrs_doppler_twiddle_rom.sv
rtl/doppler/mrs_doppler_pass_cnt.sv
rtl/doppler/mrs_doppler_tbl.sv
rtl/doppler/mrs_doppler_rd.sv
rtl/doppler/mrs_doppler_tilebuf.sv
rtl/doppler/mrs_doppler_feed.sv
rtl/doppler/mrs_doppler_bf.sv
rtl/doppler/mrs_doppler_round.sv
rtl/doppler/mrs_doppler_tw.sv
rtl/doppler/mrs_doppler_shuffle.sv
rtl/doppler/mrs_doppler_fft.sv
rtl/doppler/mrs_doppler_rot.sv
rtl/doppler/mrs_doppler_post.sv
rtl/doppler/mrs_doppler_outbuf.sv
rtl/doppler/mrs_doppler_encode.sv
rtl/doppler/mrs_doppler_drain.sv
rtl/doppler/mrs_doppler_nci.sv
rtl/doppler/mrs_doppler.sv
