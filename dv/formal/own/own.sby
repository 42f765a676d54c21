[tasks]
small
full

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
# N_tx up to 2, N_l up to 2 and N_s up to 4 in the small task, the whole range in the full task
small: read_slang -G TX_LIMIT=2 -G LOOP_LIMIT=2 -G BEATS_LIMIT=2 --top own_formal mrs_pkg.sv mrs_cfg_if.sv mrs_acq_if.sv mrs_tone_if.sv mrs_evt_if.sv mrs_hs_if.sv mrs_fifo.sv mrs_ingest_pkg.sv own_stubs.sv mrs_ingest_sat.sv mrs_ingest_skid.sv mrs_ingest_inject.sv mrs_ingest_rx.sv mrs_ingest.sv mrs_tone_gen.sv own_formal.sv
full: read_slang -G TX_LIMIT=12 -G LOOP_LIMIT=128 -G BEATS_LIMIT=128 --top own_formal mrs_pkg.sv mrs_cfg_if.sv mrs_acq_if.sv mrs_tone_if.sv mrs_evt_if.sv mrs_hs_if.sv mrs_fifo.sv mrs_ingest_pkg.sv own_stubs.sv mrs_ingest_sat.sv mrs_ingest_skid.sv mrs_ingest_inject.sv mrs_ingest_rx.sv mrs_ingest.sv mrs_tone_gen.sv own_formal.sv
prep -top own_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_acq_if.sv
rtl/if/mrs_tone_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_hs_if.sv
rtl/common/mrs_fifo.sv
rtl/ingest/mrs_ingest_pkg.sv
rtl/ingest/mrs_ingest_sat.sv
rtl/ingest/mrs_ingest_skid.sv
rtl/ingest/mrs_ingest_inject.sv
rtl/ingest/mrs_ingest_rx.sv
rtl/ingest/mrs_ingest.sv
rtl/tone/mrs_tone_gen.sv
dv/formal/own/own_stubs.sv
dv/formal/own/own_formal.sv
