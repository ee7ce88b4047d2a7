rtl/out/tdm_out.sv
