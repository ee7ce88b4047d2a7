rtl/checkers/tdm_search_stage_checker.sv
rtl/checkers/tdm_search_pipe_checker.sv
rtl/checkers/tdm_search_order_sva.sv
rtl/checkers/tdm_search_stage_order_sva.sv
