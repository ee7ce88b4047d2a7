rtl/checkers/tdm_stream_checker.sv
rtl/checkers/tdm_order_checker.sv
rtl/checkers/tdm_fifo_checker.sv
rtl/checkers/tdm_elastic_checker.sv
