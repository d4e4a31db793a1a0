# pair_first_s3 only selects the base of the search state, which loads when
# pair_valid_s3 is set, and both leave reset together, so the reset value of
# pair_first_s3 is never used. Both flops stay unmatched, so the partition sees
# them together with the base and next values they select, and k-induction
# closes at depth 3. The soft stage is read with the parameters its generator
# gives it in the build.

[gold]
read_slang rtl/anp_pkg.sv rtl/back/anp_llr_soft.sv rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1 --keep-hierarchy
hierarchy -top anp_llr_soft$anp_llr_gen.g_soft.u_soft
rename anp_llr_soft$anp_llr_gen.g_soft.u_soft anp_llr_soft
prep -top anp_llr_soft

[gate]
read_slang build/mutants_equiv/m12/tree/rtl/anp_pkg.sv build/mutants_equiv/m12/tree/rtl/back/anp_llr_soft.sv build/mutants_equiv/m12/tree/rtl/back/anp_llr_gen.sv --top anp_llr_gen -G PRIOR_INPUT=1 -G LAYERS_MAX=8 -G QAM1024=1 --keep-hierarchy
hierarchy -top anp_llr_soft$anp_llr_gen.g_soft.u_soft
rename anp_llr_soft$anp_llr_gen.g_soft.u_soft anp_llr_soft
prep -top anp_llr_soft

[match anp_llr_soft]
gold-nomatch pair_first_s3,pair_valid_s3,found_base,clipped_base,mag_base,found_next,clipped_next,mag_next

[strategy sby]
use sby
engine smtbmc yices
depth 3
