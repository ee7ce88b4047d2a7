rtl/checkers/tdm_ingest_checker.sv
rtl/checkers/tdm_ingest_buffers_checker.sv
