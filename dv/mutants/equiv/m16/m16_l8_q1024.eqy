# power_pair_q[0] takes the larger of two totals, and on a tie both sides carry
# the same value, so the register input is the same function in gold and gate

[gold]
read_slang rtl/anp_pkg.sv rtl/qr/anp_qr_pkg.sv rtl/common/anp_ram_pkg.sv rtl/common/anp_ram_1r1w.sv rtl/qr/anp_qr_seed.sv rtl/qr/anp_qr_isqrt.sv rtl/qr/anp_qr_rsqrt.sv rtl/qr/anp_qr_scale.sv --top anp_qr_scale -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_qr_scale
memory_map

[gate]
read_slang build/mutants_equiv/m16/tree/rtl/anp_pkg.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_pkg.sv build/mutants_equiv/m16/tree/rtl/common/anp_ram_pkg.sv build/mutants_equiv/m16/tree/rtl/common/anp_ram_1r1w.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_seed.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_isqrt.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_rsqrt.sv build/mutants_equiv/m16/tree/rtl/qr/anp_qr_scale.sv --top anp_qr_scale -G LAYERS_MAX=8 -G QAM1024=1
prep -top anp_qr_scale
memory_map

# a short sat pass settles most partitions, and the few noise product bits,
# which take minutes each, go to a second pass without a time limit
[strategy sat]
use sat
depth 1
timeout 10

[strategy sat_long]
use sat
depth 1
