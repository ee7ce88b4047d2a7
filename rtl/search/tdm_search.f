-f rtl/search/tdm_search_pipe.f
rtl/search/tdm_search_fe_bank.sv
rtl/search/tdm_search_rotate_lane.sv
rtl/search/tdm_search_rotate.sv
rtl/search/tdm_search_backlog.sv
rtl/search/tdm_search_y0_fifo.sv
rtl/search/tdm_search_loader.sv
rtl/search/tdm_search_fe.sv
rtl/search/tdm_search.sv
