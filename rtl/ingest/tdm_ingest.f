rtl/ingest/tdm_ingest_pkg.sv
rtl/ingest/tdm_ingest_frame.sv
rtl/ingest/tdm_ingest_jobs.sv
rtl/ingest/tdm_ingest_chbuf.sv
rtl/ingest/tdm_ingest_rebuf.sv
rtl/ingest/tdm_ingest.sv
