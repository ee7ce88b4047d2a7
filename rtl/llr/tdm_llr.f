rtl/llr/tdm_llr_bank.sv
rtl/llr/tdm_llr_error.sv
rtl/llr/tdm_llr_gain.sv
rtl/llr/tdm_llr_lane.sv
rtl/llr/tdm_llr_map.sv
rtl/llr/tdm_llr_metric.sv
rtl/llr/tdm_llr_soft.sv
rtl/llr/tdm_llr_sum.sv
rtl/llr/tdm_llr.sv
