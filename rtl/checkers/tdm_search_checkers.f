-f rtl/checkers/tdm_search_pipe_checker.f
