[tasks]
order
progress
reach

[options]
order: mode bmc
order: depth 16
progress: mode bmc
progress: depth 24
reach: mode cover
reach: depth 16

[engines]
order: abc bmc3
progress: abc bmc3
reach: smtbmc yices

[script]
order: read_slang -f files.f --top tdm_search_pipe_formal -G LEVELS=2 -G M_MAX=2 -G PROGRESS=0
reach: read_slang -f files.f --top tdm_search_pipe_formal -G LEVELS=2 -G M_MAX=2 -G PROGRESS=0
progress: read_slang -f files.f --top tdm_search_pipe_formal -G LEVELS=2 -G M_MAX=2 -G PROGRESS=1 -G STAGE_PATIENCE=4
prep -top tdm_search_pipe_formal
flatten
cutpoint w:*u_count.above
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
