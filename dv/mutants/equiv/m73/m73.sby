[tasks]
prior
prior_q1024
prior_l8
prior_l8_q1024

[options]
mode prove

[engines]
abc pdr

[script]
prior: read_slang -D FORMAL --top anp_qr_ped_split --blackboxed-module anp_qr_scale --blackboxed-module anp_qr_step --blackboxed-module anp_fifo anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_fifo.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_step.sv anp_qr_mutant.sv anp_qr_ped_split.sv
prior_q1024: read_slang -D FORMAL --top anp_qr_ped_split --blackboxed-module anp_qr_scale --blackboxed-module anp_qr_step --blackboxed-module anp_fifo -G QAM1024=1 anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_fifo.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_step.sv anp_qr_mutant.sv anp_qr_ped_split.sv
prior_l8: read_slang -D FORMAL --top anp_qr_ped_split --blackboxed-module anp_qr_scale --blackboxed-module anp_qr_step --blackboxed-module anp_fifo -G LAYERS_MAX=8 anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_fifo.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_step.sv anp_qr_mutant.sv anp_qr_ped_split.sv
prior_l8_q1024: read_slang -D FORMAL --top anp_qr_ped_split --blackboxed-module anp_qr_scale --blackboxed-module anp_qr_step --blackboxed-module anp_fifo -G LAYERS_MAX=8 -G QAM1024=1 anp_pkg.sv anp_qr_pkg.sv anp_ram_pkg.sv anp_ram_1r1w.sv anp_fifo.sv anp_qr_seed.sv anp_qr_isqrt.sv anp_qr_rsqrt.sv anp_qr_scale.sv anp_qr_step.sv anp_qr_mutant.sv anp_qr_ped_split.sv
prep -top anp_qr_ped_split
cutpoint -blackbox

[files]
rtl/anp_pkg.sv
rtl/qr/anp_qr_pkg.sv
rtl/common/anp_ram_pkg.sv
rtl/common/anp_ram_1r1w.sv
rtl/common/anp_fifo.sv
rtl/qr/anp_qr_seed.sv
rtl/qr/anp_qr_isqrt.sv
rtl/qr/anp_qr_rsqrt.sv
rtl/qr/anp_qr_scale.sv
rtl/qr/anp_qr_step.sv
build/mutants_equiv/m73/mutant/anp_qr_mutant.sv
dv/mutants/equiv/m73/anp_qr_ped_split.sv
