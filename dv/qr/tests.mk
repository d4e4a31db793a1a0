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
