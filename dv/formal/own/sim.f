rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_acq_if.sv
rtl/if/mrs_tone_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_hs_if.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/mrs_ram_pad_read.sv
rtl/common/mrs_ram_1r1w.sv
rtl/common/mrs_fifo.sv
rtl/ingest/mrs_ingest_pkg.sv
rtl/ingest/mrs_ingest_taper_rom.sv
rtl/ingest/mrs_ingest_sat.sv
rtl/ingest/mrs_ingest_skid.sv
rtl/ingest/mrs_ingest_inject.sv
rtl/ingest/mrs_ingest_rx.sv
rtl/ingest/mrs_ingest_cond.sv
rtl/ingest/mrs_ingest.sv
rtl/tone/mrs_tone_gen.sv
rtl/assert/mrs_hs_chk.sv
rtl/assert/mrs_fifo_chk.sv
rtl/assert/mrs_common_bind.sv
rtl/ingest/mrs_ingest_chk.sv
rtl/ingest/mrs_ingest_rx_chk.sv
rtl/ingest/mrs_ingest_inject_chk.sv
rtl/ingest/mrs_ingest_cond_chk.sv
rtl/ingest/mrs_ingest_skid_chk.sv
rtl/ingest/mrs_ingest_bind.sv
dv/formal/own/own_formal.sv
dv/formal/own/own_sva.sv
dv/formal/own/tb_own_formal.sv
