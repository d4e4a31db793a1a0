[tasks]
level2
level3
level2_l8
level3_l8
level8_l8
level9_l8
level2_prior
level3_prior
level2_prior_q1024
level3_prior_q1024
level2_prior_l8
level3_prior_l8
level8_prior_l8
level9_prior_l8
level2_prior_l8_q1024
level3_prior_l8_q1024
level8_prior_l8_q1024
level9_prior_l8_q1024

[options]
mode prove

[engines]
abc orpos; pdr

[script]
level2: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level2_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level8_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=8 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level9_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=9 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level2_prior: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3_prior: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level2_prior_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3_prior_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level2_prior_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3_prior_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level8_prior_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=8 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level9_prior_l8: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=9 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level2_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=2 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level3_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=3 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level8_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=8 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
level9_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_unit_miter -G LEVEL=9 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_unit_miter.sv
prep -top anp_level_pe_unit_miter

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
build/mutants_equiv/m44/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m44/anp_level_pe_unit_miter.sv
