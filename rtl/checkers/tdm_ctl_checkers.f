rtl/checkers/tdm_ctl_checker.sv
