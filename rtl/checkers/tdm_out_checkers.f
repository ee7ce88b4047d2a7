rtl/checkers/tdm_out_checker.sv
rtl/checkers/tdm_out_order_sva.sv
