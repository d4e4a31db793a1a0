[tasks]
mult_default mult
mult_q1024_l8 mult
unit_default unit
unit_q1024_l8 unit
mult_prior mult
mult_prior_q1024 mult
mult_prior_l8 mult
mult_prior_l8_q1024 mult
unit_prior unit
unit_prior_q1024 unit
unit_prior_l8 unit
unit_prior_l8_q1024 unit

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
mult_default: read_slang -D FORMAL --top anp_rotate_mult_top_zero anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
mult_q1024_l8: read_slang -D FORMAL --top anp_rotate_mult_top_zero -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
unit_default: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
unit_q1024_l8: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
mult_prior: read_slang -D FORMAL --top anp_rotate_mult_top_zero anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
mult_prior_q1024: read_slang -D FORMAL --top anp_rotate_mult_top_zero -G QAM1024=1 anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
mult_prior_l8: read_slang -D FORMAL --top anp_rotate_mult_top_zero -G LAYERS_MAX=8 anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
mult_prior_l8_q1024: read_slang -D FORMAL --top anp_rotate_mult_top_zero -G QAM1024=1 -G LAYERS_MAX=8 anp_pkg.sv anp_rotate_mult.sv anp_rotate_mult_top_zero.sv
unit_prior: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult --blackboxed-module anp_prior_map -G PRIOR_INPUT=1 anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_prior_map.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
unit_prior_q1024: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult --blackboxed-module anp_prior_map -G QAM1024=1 -G PRIOR_INPUT=1 anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_prior_map.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
unit_prior_l8: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult --blackboxed-module anp_prior_map -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_prior_map.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
unit_prior_l8_q1024: read_slang -D FORMAL --top anp_rotate_cut_top_zero --blackboxed-module anp_rotate_mult --blackboxed-module anp_prior_map -G QAM1024=1 -G LAYERS_MAX=8 -G PRIOR_INPUT=1 anp_pkg.sv anp_fifo.sv anp_rotate_mult.sv anp_prior_map.sv anp_rotate_mutant.sv anp_rotate_cut_top_zero.sv
mult: prep -top anp_rotate_mult_top_zero
unit: prep -top anp_rotate_cut_top_zero
unit: cutpoint -blackbox

[files]
rtl/anp_pkg.sv
rtl/common/anp_fifo.sv
rtl/front/anp_rotate_mult.sv
rtl/front/anp_prior_map.sv
build/mutants_equiv/m63/mutant/anp_rotate_mutant.sv
dv/mutants/equiv/m63/anp_rotate_mult_top_zero.sv
dv/mutants/equiv/m63/anp_rotate_cut_top_zero.sv
