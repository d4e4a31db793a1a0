[tasks]
level2
level4
level6

[options]
mode prove

[engines]
abc orpos; pdr

[script]
level2: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=2 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level4: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=4 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
level6: read_slang -D FORMAL --top anp_level_pe_miter -G LEVEL=6 anp_pkg.sv anp_level_cancel.sv anp_level_pe.sv anp_level_pe_mutant.sv anp_level_pe_miter.sv
prep -top anp_level_pe_miter

[files]
rtl/anp_pkg.sv
rtl/search/anp_level_cancel.sv
rtl/search/anp_level_pe.sv
build/mutants_equiv/m05/mutant/anp_level_pe_mutant.sv
dv/mutants/equiv/m05/anp_level_pe_miter.sv
