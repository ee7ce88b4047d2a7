[tasks]
order
reach

[options]
order: mode prove
order: depth 4
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang tdm_pkg.sv tdm_stream_if.sv tdm_ctl_if.sv tdm_elastic.sv tdm_out.sv tdm_out_formal.sv --top tdm_out_formal
prep -top tdm_out_formal
flatten
opt_clean
splitcells
splitnets -driver
opt_dff
opt_clean
opt -fast

[files]
../../rtl/pkg/tdm_pkg.sv
../../rtl/if/tdm_stream_if.sv
../../rtl/if/tdm_ctl_if.sv
../../rtl/common/tdm_elastic.sv
../../rtl/out/tdm_out.sv
tdm_out_formal.sv
