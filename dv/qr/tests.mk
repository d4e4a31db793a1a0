# qr unit against the reference model, groups back to back
TESTS += qr_random
qr_random.f    := dv/qr/qr_tb.f
qr_random.top  := tb_anp_qr
qr_random.seed := 101
qr_random.gen  := python3 dv/qr/gen_qr_cases.py --set random --seed 101 --out $(TEST_DIR)

TESTS += qr_corner
qr_corner.f    := dv/qr/qr_tb.f
qr_corner.top  := tb_anp_qr
qr_corner.seed := 102
qr_corner.gen  := python3 dv/qr/gen_qr_cases.py --set corner --seed 102 --out $(TEST_DIR)

# descriptors of both banks differ and change after beat 0
TESTS += qr_banks
qr_banks.f        := dv/qr/qr_tb.f
qr_banks.top      := tb_anp_qr
qr_banks.seed     := 103
qr_banks.plusargs := +scramble=1
qr_banks.gen      := python3 dv/qr/gen_qr_cases.py --set banks --seed 103 --out $(TEST_DIR)

# input gaps and a reset in mid-traffic
TESTS += qr_gaps_reset
qr_gaps_reset.f        := dv/qr/qr_tb.f
qr_gaps_reset.top      := tb_anp_qr
qr_gaps_reset.seed     := 104
qr_gaps_reset.plusargs := +scramble=1 +gap_percent=30 +reset_group=17
qr_gaps_reset.gen      := python3 dv/qr/gen_qr_cases.py --set gaps --seed 104 --out $(TEST_DIR)
qr_gaps_reset.dut      := anp_qr

# 1024-QAM build: mixed constellations, noise exponents and the ped unit
TESTS += qr_q1024_random
qr_q1024_random.f      := dv/qr/qr_tb.f
qr_q1024_random.top    := tb_anp_qr
qr_q1024_random.seed   := 111
qr_q1024_random.params := QAM1024=1
qr_q1024_random.gen    := python3 dv/qr/gen_qr_cases.py --set q1024_random --seed 111 --out $(TEST_DIR)

TESTS += qr_q1024_noise
qr_q1024_noise.f      := dv/qr/qr_tb.f
qr_q1024_noise.top    := tb_anp_qr
qr_q1024_noise.seed   := 112
qr_q1024_noise.params := QAM1024=1
qr_q1024_noise.gen    := python3 dv/qr/gen_qr_cases.py --set q1024_noise --seed 112 --out $(TEST_DIR)

# zero channel with noise rows below the exponent's reach
TESTS += qr_q1024_zero
qr_q1024_zero.f      := dv/qr/qr_tb.f
qr_q1024_zero.top    := tb_anp_qr
qr_q1024_zero.seed   := 113
qr_q1024_zero.params := QAM1024=1
qr_q1024_zero.gen    := python3 dv/qr/gen_qr_cases.py --set q1024_zero --seed 113 --out $(TEST_DIR)

TESTS += qr_q1024_banks_gaps
qr_q1024_banks_gaps.f        := dv/qr/qr_tb.f
qr_q1024_banks_gaps.top      := tb_anp_qr
qr_q1024_banks_gaps.seed     := 114
qr_q1024_banks_gaps.params   := QAM1024=1
qr_q1024_banks_gaps.plusargs := +scramble=1 +gap_percent=30 +reset_group=23
qr_q1024_banks_gaps.gen      := python3 dv/qr/gen_qr_cases.py --set q1024_banks --seed 114 --out $(TEST_DIR)
qr_q1024_banks_gaps.dut      := anp_qr

# weak matrices, every used component of A24 in 0 to 255, which take g = 13
TESTS += qr_weak
qr_weak.f    := dv/qr/qr_tb.f
qr_weak.top  := tb_anp_qr
qr_weak.seed := 105
qr_weak.gen  := python3 dv/qr/gen_qr_cases.py --set weak --seed 105 --out $(TEST_DIR)

TESTS += qr_q1024_weak
qr_q1024_weak.f      := dv/qr/qr_tb.f
qr_q1024_weak.top    := tb_anp_qr
qr_q1024_weak.seed   := 115
qr_q1024_weak.params := QAM1024=1
qr_q1024_weak.gen    := python3 dv/qr/gen_qr_cases.py --set q1024_weak --seed 115 --out $(TEST_DIR)

# weak, zero and ordinary groups in every order, with input gaps, both banks and a reset
TESTS += qr_weak_gaps_reset
qr_weak_gaps_reset.f        := dv/qr/qr_tb.f
qr_weak_gaps_reset.top      := tb_anp_qr
qr_weak_gaps_reset.seed     := 106
qr_weak_gaps_reset.plusargs := +scramble=1 +gap_percent=30 +reset_group=17
qr_weak_gaps_reset.gen      := python3 dv/qr/gen_qr_cases.py --set weak_mixed --seed 106 --out $(TEST_DIR)
qr_weak_gaps_reset.dut      := anp_qr

# 8-layer build: 16 x 8 working matrix, every layer count and modulation
TESTS += qr_l8_random
qr_l8_random.f      := dv/qr/qr_tb.f
qr_l8_random.top    := tb_anp_qr
qr_l8_random.seed   := 121
qr_l8_random.params := LAYERS_MAX=8
qr_l8_random.gen    := python3 dv/qr/gen_qr_cases.py --set l8_random --seed 121 --out $(TEST_DIR)

# sorted, rank-deficient, zero, full-scale and weak matrices
TESTS += qr_l8_corner
qr_l8_corner.f      := dv/qr/qr_tb.f
qr_l8_corner.top    := tb_anp_qr
qr_l8_corner.seed   := 122
qr_l8_corner.params := LAYERS_MAX=8
qr_l8_corner.gen    := python3 dv/qr/gen_qr_cases.py --set l8_corner --seed 122 --out $(TEST_DIR)

TESTS += qr_l8_banks
qr_l8_banks.f        := dv/qr/qr_tb.f
qr_l8_banks.top      := tb_anp_qr
qr_l8_banks.seed     := 123
qr_l8_banks.params   := LAYERS_MAX=8
qr_l8_banks.plusargs := +scramble=1
qr_l8_banks.gen      := python3 dv/qr/gen_qr_cases.py --set l8_banks --seed 123 --out $(TEST_DIR)

TESTS += qr_l8_gaps_reset
qr_l8_gaps_reset.f        := dv/qr/qr_tb.f
qr_l8_gaps_reset.top      := tb_anp_qr
qr_l8_gaps_reset.seed     := 124
qr_l8_gaps_reset.params   := LAYERS_MAX=8
qr_l8_gaps_reset.plusargs := +scramble=1 +gap_percent=30 +reset_group=23
qr_l8_gaps_reset.gen      := python3 dv/qr/gen_qr_cases.py --set l8_banks --seed 124 --out $(TEST_DIR)
qr_l8_gaps_reset.dut      := anp_qr

# 8-layer build with 1024-QAM: projection term, ped unit and noise exponent with 5 to 8 layers
TESTS += qr_l8_q1024
qr_l8_q1024.f      := dv/qr/qr_tb.f
qr_l8_q1024.top    := tb_anp_qr
qr_l8_q1024.seed   := 125
qr_l8_q1024.params := LAYERS_MAX=8 QAM1024=1
qr_l8_q1024.gen    := python3 dv/qr/gen_qr_cases.py --set l8_q1024 --seed 125 --out $(TEST_DIR)

# a-priori input build: prior weight, signed ped unit and noise floor of prior groups,
# groups without priors keeping the rule of their build
TESTS += qr_prior
qr_prior.f      := dv/qr/qr_tb.f
qr_prior.top    := tb_anp_qr
qr_prior.seed   := 131
qr_prior.params := PRIOR_INPUT=1
qr_prior.gen    := python3 dv/qr/gen_qr_cases.py --set prior --seed 131 --out $(TEST_DIR)

TESTS += qr_prior_q1024
qr_prior_q1024.f      := dv/qr/qr_tb.f
qr_prior_q1024.top    := tb_anp_qr
qr_prior_q1024.seed   := 132
qr_prior_q1024.params := PRIOR_INPUT=1 QAM1024=1
qr_prior_q1024.gen    := python3 dv/qr/gen_qr_cases.py --set prior_q1024 --seed 132 --out $(TEST_DIR)

TESTS += qr_prior_l8
qr_prior_l8.f      := dv/qr/qr_tb.f
qr_prior_l8.top    := tb_anp_qr
qr_prior_l8.seed   := 133
qr_prior_l8.params := PRIOR_INPUT=1 LAYERS_MAX=8
qr_prior_l8.gen    := python3 dv/qr/gen_qr_cases.py --set prior_l8 --seed 133 --out $(TEST_DIR)

TESTS += qr_prior_l8_q1024
qr_prior_l8_q1024.f      := dv/qr/qr_tb.f
qr_prior_l8_q1024.top    := tb_anp_qr
qr_prior_l8_q1024.seed   := 134
qr_prior_l8_q1024.params := PRIOR_INPUT=1 LAYERS_MAX=8 QAM1024=1
qr_prior_l8_q1024.gen    := python3 dv/qr/gen_qr_cases.py --set prior_l8_q1024 --seed 134 --out $(TEST_DIR)

# descriptors scrambled after beat 0, input gaps and a reset, with and without priors
TESTS += qr_prior_banks_gaps
qr_prior_banks_gaps.f        := dv/qr/qr_tb.f
qr_prior_banks_gaps.top      := tb_anp_qr
qr_prior_banks_gaps.seed     := 135
qr_prior_banks_gaps.params   := PRIOR_INPUT=1
qr_prior_banks_gaps.plusargs := +scramble=1 +gap_percent=30 +reset_group=29
qr_prior_banks_gaps.gen      := python3 dv/qr/gen_qr_cases.py --set prior_banks --seed 135 --out $(TEST_DIR)
qr_prior_banks_gaps.dut      := anp_qr
