# independent floating-point and exhaustive checks of the reference model
TESTS += model_independent
model_independent.f    := dv/model/model_independent.f
model_independent.top  := tb_pass_file
model_independent.seed := 1
model_independent.gen  := python3 dv/model/check_independent.py --quick --out $(TEST_DIR)

# accuracy of the 1024-qam build against a floating-point k-best, outside the per-landing checks
.PHONY: accuracy-1024
accuracy-1024:
	@mkdir -p $(BUILD)/model
	python3 dv/model/accuracy.py --set 1024 --jobs 3 --out $(BUILD)/model/accuracy_1024.txt

# accuracy of the 8-layer build on 8x8 channels, with the default build's 4x4 curves beside it
.PHONY: accuracy-8layer
accuracy-8layer:
	@mkdir -p $(BUILD)/model
	python3 dv/model/accuracy.py --set 8layer --jobs 3 --out $(BUILD)/model/accuracy_8layer.txt

# noise-free correlated 4x4 1024-qam channel whose first rotated sample needs 23 bits
TESTS += model_correlated_1024
model_correlated_1024.f      := dv/model/model_independent.f
model_correlated_1024.top    := tb_pass_file
model_correlated_1024.seed   := 1
model_correlated_1024.gen    := python3 dv/model/check_correlated.py --out $(TEST_DIR)

# llr magnitudes of the 1024-qam build against floating-point max-log at 45 db
TESTS += model_llr_1024
model_llr_1024.f      := dv/model/model_independent.f
model_llr_1024.top    := tb_pass_file
model_llr_1024.seed   := 1
model_llr_1024.gen    := python3 dv/model/check_llr.py --out $(TEST_DIR)

# 8-layer build of the model: registers, qr over 16 rows, 8x8 decisions, and jobs of 1 to 4 layers
# that must give the same outputs with LAYERS_MAX 4 and 8
TESTS += model_layers8
model_layers8.f      := dv/model/model_independent.f
model_layers8.top    := tb_pass_file
model_layers8.seed   := 1
model_layers8.gen    := python3 dv/model/check_layers8.py --out $(TEST_DIR)

# noise-free correlated 8x8 channels whose first rotated sample needs 23 bits (24 with 1024-qam)
TESTS += model_correlated_8layer
model_correlated_8layer.f      := dv/model/model_independent.f
model_correlated_8layer.top    := tb_pass_file
model_correlated_8layer.seed   := 1
model_correlated_8layer.gen    := python3 dv/model/check_correlated8.py --out $(TEST_DIR)

# a-priori input build: exhaustive max-log map, extrinsic llrs against floating point, the review's cases,
# the ranges of the prior unit and the framing of s_prior in the block model
TESTS += model_prior
model_prior.f      := dv/model/model_independent.f
model_prior.top    := tb_pass_file
model_prior.seed   := 1
model_prior.gen    := python3 dv/model/check_prior.py --out $(TEST_DIR)

# accuracy of prior jobs against a floating-point k-best with the same caps and metric, outside the per-landing checks
.PHONY: accuracy-prior
accuracy-prior:
	@mkdir -p $(BUILD)/model
	python3 dv/model/accuracy_prior.py --jobs 6 --out $(BUILD)/model/accuracy_prior.txt
