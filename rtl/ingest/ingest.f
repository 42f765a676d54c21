rtl/ingest/mrs_ingest_pkg.sv
rtl/ingest/mrs_ingest_taper_rom.sv
rtl/ingest/mrs_ingest_sat.sv
rtl/ingest/mrs_ingest_skid.sv
rtl/ingest/mrs_ingest_inject.sv
rtl/ingest/mrs_ingest_rx.sv
rtl/ingest/mrs_ingest_cond.sv
rtl/ingest/mrs_ingest.sv
