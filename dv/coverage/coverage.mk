# line, branch and functional coverage in verilator

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_FIELDS := f top seed params plusargs gen dut
COVERAGE_JOBS ?= $(NPROC)

define coverage_newline


endef

coverage_manifest = $(foreach test,$(TESTS),$(foreach field,$(COVERAGE_FIELDS), \
  $(test).$(field) $(strip $($(test).$(field)))$(coverage_newline)))

.PHONY: coverage
coverage: $(BUILD)/anp.f $(BUILD)/anp_chk.f
	$(shell mkdir -p $(COVERAGE_DIR))$(file >$(COVERAGE_DIR)/tests.txt,$(coverage_manifest))
	@python3 dv/coverage/coverage.py --tests $(COVERAGE_DIR)/tests.txt \
	  --out $(COVERAGE_DIR) --jobs $(COVERAGE_JOBS)
