rtl/checkers/tdm_lll_checker.sv
