rtl/ingest/mrs_ingest_chk.sv
rtl/ingest/mrs_ingest_rx_chk.sv
rtl/ingest/mrs_ingest_inject_chk.sv
rtl/ingest/mrs_ingest_cond_chk.sv
rtl/ingest/mrs_ingest_skid_chk.sv
rtl/ingest/mrs_ingest_bind.sv
