# Without the a-priori input the prior flag of the soft path is read only by
# the reduction that marks it unused, so the flag itself is left unmatched and
# every output and register is compared.

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=0
prep -top anp_llr_gen
flatten

[gate]
read_slang build/mutants_equiv/m74/tree/rtl/anp_pkg.sv build/mutants_equiv/m74/tree/rtl/back/anp_llr_soft.sv build/mutants_equiv/m74/tree/rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=0
prep -top anp_llr_gen
flatten

[match anp_llr_gen]
gold-nomatch done_prior_en

[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
