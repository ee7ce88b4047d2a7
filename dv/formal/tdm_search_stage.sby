[tasks]
order
order_pairs
progress

[options]
order: mode prove
order: depth 8
order_pairs: mode prove
order_pairs: depth 8
progress: mode prove
progress: depth 35

[engines]
order: smtbmc yices
order_pairs: smtbmc yices
progress: smtbmc yices

[script]
order: read_slang -f files.f --top tdm_search_stage_formal -G PROGRESS=0
order_pairs: read_slang -f files.f --top tdm_search_stage_formal -G PROGRESS=0 -G M_MAX=4
progress: read_slang -f files.f --top tdm_search_stage_formal -G PROGRESS=1 -G PATIENCE=34
prep -top tdm_search_stage_formal
flatten
cutpoint w:*u_count.above
progress: cutpoint w:*u_stage.bank_ok w:*u_stage.needs_bank w:*u_stage.erase_now
opt_clean
memory_map
opt -fast
splitcells
splitnets -driver
opt_dff
opt_clean
opt -fast

[files]
files.f
../../rtl/pkg/tdm_pkg.sv
../../rtl/if/tdm_stream_if.sv
../../rtl/common/tdm_elastic.sv
../../rtl/common/tdm_fifo.sv
../../rtl/common/tdm_ram_sp.sv
../../rtl/search/tdm_search_pkg.sv
../../rtl/search/tdm_search_sort8.sv
../../rtl/search/tdm_search_merge.sv
../../rtl/search/tdm_search_select.sv
../../rtl/search/tdm_search_centre.sv
../../rtl/search/tdm_search_count.sv
../../rtl/search/tdm_search_expand.sv
../../rtl/search/tdm_search_gather.sv
../../rtl/search/tdm_search_ctx.sv
../../rtl/search/tdm_search_stage.sv
../../rtl/search/tdm_search_pipe.sv
tdm_search_count_formal_env.sv
tdm_search_pipe_formal.sv
tdm_search_stage_formal.sv
