rtl/state_buf/tdm_state_buf.sv
