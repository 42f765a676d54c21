rtl/assert/mrs_hs_chk.sv
rtl/assert/mrs_fifo_chk.sv
rtl/assert/mrs_common_bind.sv
rtl/assert/mrs_ram_chk.sv
rtl/assert/mrs_ram_bind.sv
rtl/assert/mrs_bfp_enc_chk.sv
rtl/assert/mrs_bfp_dec_chk.sv
rtl/assert/mrs_bfp_bind.sv
-f rtl/ctrl/assert.f
-f rtl/ingest/assert.f
-f rtl/range_fft/assert.f
-f rtl/mem/assert.f
-f rtl/doppler/assert.f
-f rtl/cfar/assert.f
-f rtl/vel/assert.f
-f rtl/snap/assert.f
-f rtl/bf/assert.f
-f rtl/dml/assert.f
-f rtl/dmle/assert.f
-f rtl/pcw/assert.f
-f rtl/tone/assert.f
