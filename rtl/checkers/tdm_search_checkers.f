-f rtl/checkers/tdm_search_pipe_checker.f
rtl/checkers/tdm_search_fe_checker.sv
