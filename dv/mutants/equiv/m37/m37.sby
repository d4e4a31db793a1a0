[tasks]
q1024
l8_q1024

[options]
mode prove

[engines]
abc pdr

[script]
q1024: read_slang -D FORMAL --top anp_qr_scale_miter anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_scale_mutant.sv anp_qr_scale_miter.sv
l8_q1024: read_slang -D FORMAL --top anp_qr_scale_miter anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_scale_mutant.sv anp_qr_scale_miter.sv -G LAYERS_MAX=8
prep -top anp_qr_scale_miter

[files]
rtl/anp_pkg.sv
rtl/qr/anp_qr_pkg.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_1r1w.sv
rtl/qr/anp_qr_seed.sv
rtl/qr/anp_qr_isqrt.sv
rtl/qr/anp_qr_rsqrt.sv
rtl/qr/anp_qr_scale.sv
build/mutants_equiv/m37/mutant/anp_qr_scale_mutant.sv
dv/mutants/equiv/m37/anp_qr_scale_miter.sv
