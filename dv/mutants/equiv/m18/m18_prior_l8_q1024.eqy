# 256-QAM folds an odd magnitude twice and stays odd, 1 or 3, so "> 2" and
# ">= 2" agree on every legal symbol. The wrapper holds the symbol inputs on
# the odd-integer grid of the interface.

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv rtl/back/anp_llr_gen.sv dv/mutants/equiv/m18/anp_llr_gen_odd.sv --top anp_llr_gen_odd -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen_odd
flatten

[gate]
read_slang build/mutants_equiv/m18/tree/rtl/anp_pkg.sv build/mutants_equiv/m18/tree/rtl/back/anp_llr_soft.sv build/mutants_equiv/m18/tree/rtl/back/anp_llr_gen.sv dv/mutants/equiv/m18/anp_llr_gen_odd.sv --top anp_llr_gen_odd -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_llr_gen_odd
flatten

# sat settles most partitions at once and gives up on the multipliers, whose
# two copies share their operands and merge in the AIG that PDR works on
[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
