rtl/llr/tdm_llr_bank.sv
rtl/llr/tdm_llr_gain.sv
rtl/llr/tdm_llr_lane.sv
rtl/llr/tdm_llr_metric.sv
rtl/llr/tdm_llr_soft.sv
rtl/llr/tdm_llr.sv
