# Rounding of the LLL size-reduction coefficient against its truncated variant

[gold]
read_slang rtl/pkg/tdm_pkg.sv dv/mutants/proofs/tdm_lll_round_shift_cone.sv --top tdm_lll_round_shift_cone
prep -top tdm_lll_round_shift_cone

[gate]
read_slang -D MUTATED rtl/pkg/tdm_pkg.sv dv/mutants/proofs/tdm_lll_round_shift_cone.sv --top tdm_lll_round_shift_cone
prep -top tdm_lll_round_shift_cone

# Keep the product inside the partition, because the proof rests on its range
[match tdm_lll_round_shift_cone]
gold-nomatch product
gate-nomatch product

[strategy sat]
use sat
depth 1
