[tasks]
level2
level4
level6
level2_q1024
level4_q1024
level6_q1024
level2_l8
level4_l8
level6_l8
level8_l8
level10_l8
level12_l8
level14_l8
level2_l8_q1024
level4_l8_q1024
level6_l8_q1024
level8_l8_q1024
level10_l8_q1024
level12_l8_q1024
level14_l8_q1024
level2_prior
level4_prior
level6_prior
level2_prior_q1024
level4_prior_q1024
level6_prior_q1024
level2_prior_l8
level4_prior_l8
level6_prior_l8
level8_prior_l8
level10_prior_l8
level12_prior_l8
level14_prior_l8
level2_prior_l8_q1024
level4_prior_l8_q1024
level6_prior_l8_q1024
level8_prior_l8_q1024
level10_prior_l8_q1024
level12_prior_l8_q1024
level14_prior_l8_q1024

[options]
mode prove

[engines]
abc orpos; pdr

[script]
level2: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level8_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=8 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level10_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=10 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level12_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=12 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level14_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=14 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level8_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=8 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level10_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=10 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level12_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=12 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level14_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=14 -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_prior: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_prior: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_prior: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_prior_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_prior_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_prior_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level8_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=8 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level10_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=10 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level12_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=12 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level14_prior_l8: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=14 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level2_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level8_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=8 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level10_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=10 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level12_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=12 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level14_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=14 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
prep -top anp_level_pe_miter

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
build/mutants_equiv/m05/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m05/anp_level_pe_miter.sv
