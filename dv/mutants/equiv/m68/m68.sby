[tasks]
q1024
q1024_l8

[options]
mode prove

[engines]
abc pdr

[script]
q1024: read_slang -D FORMAL --top anp_qr_scale_unit_clamp anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale_mutant.sv anp_qr_scale_unit_clamp.sv
q1024_l8: read_slang -D FORMAL --top anp_qr_scale_unit_clamp -G LAYERS_MAX=8 anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale_mutant.sv anp_qr_scale_unit_clamp.sv
prep -top anp_qr_scale_unit_clamp

[files]
rtl/anp_pkg.sv
rtl/qr/anp_qr_pkg.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_1r1w.sv
rtl/qr/anp_qr_seed.sv
rtl/qr/anp_qr_isqrt.sv
rtl/qr/anp_qr_rsqrt.sv
build/mutants_equiv/m68/mutant/anp_qr_scale_mutant.sv
dv/mutants/equiv/m68/anp_qr_scale_unit_clamp.sv
