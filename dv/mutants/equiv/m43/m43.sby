[tasks]
level2
level3
level2_l8
level3_l8
level8_l8
level9_l8

[options]
mode prove

[engines]
abc pdr

[script]
level2: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
level3: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=3 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
level2_l8: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=2 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
level3_l8: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=3 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
level8_l8: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=8 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
level9_l8: read_slang -D FORMAL --top anp_level_pe_bias_hold -G LEVEL=9 -G LAYERS_MAX=8 anp_pkg.sv anp_level_cancel.sv anp_level_pe_mutant.sv anp_level_pe_bias_hold.sv
prep -top anp_level_pe_bias_hold

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
build/mutants_equiv/m43/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m43/anp_level_pe_bias_hold.sv
