# R word select of the LLL state writer against the select with the offset added

[gold]
read_slang rtl/pkg/tdm_pkg.sv dv/mutants/proofs/tdm_lll_writer_word_cone.sv --top tdm_lll_writer_word_cone
prep -top tdm_lll_writer_word_cone

[gate]
read_slang -D MUTATED rtl/pkg/tdm_pkg.sv dv/mutants/proofs/tdm_lll_writer_word_cone.sv --top tdm_lll_writer_word_cone
prep -top tdm_lll_writer_word_cone

[strategy sat]
use sat
depth 1
