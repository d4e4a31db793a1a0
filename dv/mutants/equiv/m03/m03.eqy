# with pair_valid_s2 set out of reset, stage 3 and the search state take one
# load of stale data, two cycles after reset. The first pair of a vector
# reaches stage 3 a cycle later at the earliest and restarts the search state,
# and the generator reads the state only with its valid. The wrapper supplies
# that framing, and the stage 3 and search flops stay unmatched. PDR has not
# converged on it, so the row is waived.

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv dv/mutants/equiv/m03/anp_llr_soft_framed.sv --top anp_llr_soft_framed
prep -top anp_llr_soft_framed
flatten

[gate]
read_slang build/mutants_equiv/m03/tree/rtl/anp_pkg.sv build/mutants_equiv/m03/tree/rtl/back/anp_llr_soft.sv dv/mutants/equiv/m03/anp_llr_soft_framed.sv --top anp_llr_soft_framed
prep -top anp_llr_soft_framed
flatten

[match *]
gold-nomatch started_q,first_framed,done_*,u_soft.gen_soft_first
gold-nomatch u_soft.pair_valid_s2,u_soft.pair_valid_s3,u_soft.pair_first_s3,u_soft.pair_last_s3
gold-nomatch u_soft.*_s3,u_soft.*_s3[*],u_soft.*_q,u_soft.*_base,u_soft.*_next
gold-nomatch u_soft.soft_gen_*,u_soft.shift_s2,u_soft.shifted_s2

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
