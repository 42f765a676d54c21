rtl/pkg/mrs_pkg.sv
rtl/if/mrs_hs_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_acq_if.sv
rtl/if/mrs_tone_if.sv
rtl/if/mrs_sig_if.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_tbl_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_nci_if.sv
rtl/if/mrs_vel_if.sv
rtl/if/mrs_wr_if.sv
rtl/if/mrs_rd_if.sv
rtl/if/mrs_apb_if.sv
rtl/if/mrs_axi_if.sv
rtl/if/mrs_prod_if.sv
rtl/common/mrs_ram_1p.sv
rtl/common/mrs_ram_1r1w.sv
rtl/common/mrs_ram_pad_read.sv
rtl/common/mrs_fifo.sv
rtl/common/mrs_crc32.sv
rtl/common/mrs_reset_reg.sv
rtl/common/mrs_cmul.sv
rtl/common/mrs_sine_rom.sv
rtl/common/mrs_div.sv
rtl/common/mrs_log2.sv
rtl/common/mrs_bfp_enc_bound.sv
rtl/common/mrs_bfp_enc_pick.sv
rtl/common/mrs_bfp_enc_prep.sv
rtl/common/mrs_bfp_enc_mul.sv
rtl/common/mrs_bfp_enc_round.sv
rtl/common/mrs_bfp_enc.sv
rtl/common/mrs_bfp_dec_mul.sv
rtl/common/mrs_bfp_dec_round.sv
rtl/common/mrs_bfp_dec.sv
-f rtl/ctrl/ctrl.f
-f rtl/ingest/ingest.f
-f rtl/range_fft/range_fft.f
-f rtl/mem/mem.f
-f rtl/doppler/doppler.f
-f rtl/cfar/cfar.f
-f rtl/snap/snap.f
-f rtl/bf/bf.f
-f rtl/dml/dml.f
-f rtl/dmle/dmle.f
-f rtl/pcw/pcw.f
-f rtl/vel/vel.f
-f rtl/tone/tone.f
rtl/top/mrs_top.sv
