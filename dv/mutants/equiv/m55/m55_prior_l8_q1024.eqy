# folded keeps SYM_W - 1 bits, and the low bits of a negation do not depend on
# the width it is taken at, so the wider cast assigns the same value

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen
flatten

[gate]
read_slang build/mutants_equiv/m55/tree/rtl/anp_pkg.sv build/mutants_equiv/m55/tree/rtl/back/anp_llr_soft.sv build/mutants_equiv/m55/tree/rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen
flatten

[strategy sat]
use sat
depth 1
