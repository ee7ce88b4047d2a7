rtl/checkers/tdm_llr_checker.sv
rtl/checkers/tdm_llr_sign_checker.sv
