[tasks]
level2
level3
level2_q1024
level0_l8
level14_l8
level14_l8_q1024
level2_prior
level3_prior
level2_prior_q1024
level0_prior_l8
level14_prior_l8
level14_prior_l8_q1024

[options]
mode prove

[engines]
abc pdr

[script]
level2: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level3: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=3 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level2_q1024: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=2 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level0_l8: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=0 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level14_l8: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=14 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level14_l8_q1024: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=14 -G LAYERS_MAX=8 -G QAM1024=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level2_prior: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=2 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level3_prior: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=3 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level2_prior_q1024: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=2 -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level0_prior_l8: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=0 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level14_prior_l8: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=14 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
level14_prior_l8_q1024: read_slang -D FORMAL --top anp_level_pe_grid_fresh -G LEVEL=14 -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_grid_fresh.sv
prep -top anp_level_pe_grid_fresh

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
build/mutants_equiv/m62/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m62/anp_level_pe_grid_fresh.sv
