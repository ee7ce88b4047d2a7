rtl/lll/tdm_lll_core.sv
rtl/lll/tdm_lll_writer.sv
rtl/lll/tdm_lll.sv
