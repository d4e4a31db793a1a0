# the 1024-QAM fold takes an odd magnitude to |m - 16|, which is odd, so
# "> 8" and ">= 8" agree on every legal symbol. The wrapper holds the symbol
# inputs on the odd-integer grid of the interface.

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv rtl/back/anp_llr_gen.sv dv/mutants/equiv/m18/anp_llr_gen_odd.sv --top anp_llr_gen_odd -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen_odd
flatten

[gate]
read_slang build/mutants_equiv/m54/tree/rtl/anp_pkg.sv build/mutants_equiv/m54/tree/rtl/back/anp_llr_soft.sv build/mutants_equiv/m54/tree/rtl/back/anp_llr_gen.sv dv/mutants/equiv/m18/anp_llr_gen_odd.sv --top anp_llr_gen_odd -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen_odd
flatten

# sat settles most partitions at once, and PDR carries the odd grid from the
# inputs through the symbol registers to the fold
[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
