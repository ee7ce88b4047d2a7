rtl/checkers/tdm_state_buf_checker.sv
