# independent floating-point and exhaustive checks of the reference model
TESTS += model_independent
model_independent.f    := dv/model/model_independent.f
model_independent.top  := tb_pass_file
model_independent.seed := 1
model_independent.gen  := python3 dv/model/check_independent.py --quick --out $(TEST_DIR)
