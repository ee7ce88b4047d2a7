rtl/lll/tdm_lll_sr_lane.sv
rtl/lll/tdm_lll_sr.sv
rtl/lll/tdm_lll_lovasz.sv
rtl/lll/tdm_lll_rot_lane.sv
rtl/lll/tdm_lll_rot.sv
rtl/lll/tdm_lll_core.sv
rtl/lll/tdm_lll_writer.sv
rtl/lll/tdm_lll.sv
