rtl/checkers/tdm_qr_checker.sv
