[tasks]
level0
level2
level3
level14
level14_q1024
level0_prior_l8
level2_prior_l8
level3_prior_l8
level14_prior_l8
level14_prior_l8_q1024

[options]
mode prove

[engines]
abc pdr

[script]
level0: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=0 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level2: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level3: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=3 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level14: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=14 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level14_q1024: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=14 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level0_prior_l8: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=0 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level2_prior_l8: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=2 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level3_prior_l8: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=3 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level14_prior_l8: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=14 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
level14_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_coarse_miter -G LEVEL=14 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_coarse_miter.sv
prep -top anp_level_pe_coarse_miter

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
build/mutants_equiv/m58/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m58/anp_level_pe_coarse_miter.sv
