rtl/search/tdm_search_pkg.sv
rtl/search/tdm_search_sort8.sv
rtl/search/tdm_search_merge.sv
rtl/search/tdm_search_select.sv
rtl/search/tdm_search_centre.sv
rtl/search/tdm_search_count.sv
rtl/search/tdm_search_expand.sv
rtl/search/tdm_search_ctx.sv
rtl/search/tdm_search_gather.sv
rtl/search/tdm_search_stage.sv
rtl/search/tdm_search_pipe.sv
