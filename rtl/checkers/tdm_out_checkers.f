rtl/checkers/tdm_out_checker.sv
