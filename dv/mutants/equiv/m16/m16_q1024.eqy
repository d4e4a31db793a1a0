# power_pair_q[0] takes the larger of two totals, and on a tie both sides carry
# the same value, so the register input is the same function in gold and gate

[gold]
read_slang rtl/anp_pkg.sv rtl/qr/anp_qr_pkg.sv rtl/common/anp_ram_pkg.sv rtl/common/anp_ram_1r1w.sv rtl/qr/anp_qr_seed.sv rtl/qr/anp_qr_isqrt.sv rtl/qr/anp_qr_rsqrt.sv rtl/qr/anp_qr_scale.sv --top anp_qr_scale -G QAM1024=1
prep -top anp_qr_scale
memory_map
opt_expr -mux_undef

[gate]
read_slang build/mutants_equiv/m16/tree/rtl/anp_pkg.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_pkg.sv build/mutants_equiv/m16/tree/rtl/common/anp_ram_pkg.sv build/mutants_equiv/m16/tree/rtl/common/anp_ram_1r1w.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_seed.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_isqrt.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_rsqrt.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_scale.sv --top anp_qr_scale -G QAM1024=1
prep -top anp_qr_scale
memory_map
opt_expr -mux_undef

# a short sat pass settles most partitions. The undefined default that a
# function call leaves on a multiplier input when its enable is low is taken
# as the other input on both sides, as synthesis does, so that the noise
# product multipliers of gold and gate merge and PDR closes them at once
[strategy sat]
use sat
depth 1
timeout 10

[strategy pdr]
use sby
engine abc pdr
