[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang tdm_ram_sp.sv tdm_search_ctx.sv tdm_search_ctx_formal.sv --top tdm_search_ctx_formal -G DEPTH=16
prep -top tdm_search_ctx_formal

[files]
../../rtl/common/tdm_ram_sp.sv
../../rtl/search/tdm_search_ctx.sv
tdm_search_ctx_formal.sv
