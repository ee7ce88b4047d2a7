[options]
mode prove

[engines]
abc pdr

[script]
read_slang tdm_elastic.sv tdm_elastic_formal.sv --top tdm_elastic_formal
prep -top tdm_elastic_formal

[files]
../../rtl/common/tdm_elastic.sv
tdm_elastic_formal.sv
