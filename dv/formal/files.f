tdm_pkg.sv
tdm_stream_if.sv
tdm_elastic.sv
tdm_fifo.sv
tdm_ram_sp.sv
tdm_search_pkg.sv
tdm_search_sort8.sv
tdm_search_merge.sv
tdm_search_select.sv
tdm_search_centre.sv
tdm_search_count.sv
tdm_search_expand.sv
tdm_search_gather.sv
tdm_search_ctx.sv
tdm_search_stage.sv
tdm_search_pipe.sv
tdm_search_count_formal_env.sv
tdm_search_pipe_formal.sv
tdm_search_stage_formal.sv
