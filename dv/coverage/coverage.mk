# line, branch and functional coverage in verilator

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_FULL_DIR := $(BUILD)/coverage_full
COVERAGE_FIELDS := f top seed params plusargs gen dut
COVERAGE_JOBS ?= $(NPROC)

define coverage_newline


endef

coverage_manifest = $(foreach test,$(1),$(foreach field,$(COVERAGE_FIELDS), \
  $(test).$(field) $(strip $($(test).$(field)))$(coverage_newline)))

# the build options at their defaults, as in rtl/anp_pkg.sv
BUILD_DEFAULTS := NUM_LANES=2 SOFT_OUTPUT=1 QAM256=1 QAM1024=0 LAYERS_MAX=4 KMAX=32 LLR_W=8 \
  GROUPS_PER_BANK=1024 PRIOR_INPUT=0
build_options = $(filter $(foreach option,$(BUILD_DEFAULTS),$(word 1,$(subst =, ,$(option)))=%),$(1))
default_build_tests = $(foreach test,$(1), \
  $(if $(filter-out $(BUILD_DEFAULTS),$(call build_options,$($(test).params))),,$(test)))

# coverage counts the tests of CI in the default build, coverage-full every declared test
define coverage_rules
.PHONY: $(1)
$(1): $$(BUILD)/anp.f $$(BUILD)/anp_chk.f
	$$(shell mkdir -p $(2))$$(file >$(2)/tests.txt,$$(call coverage_manifest,$(3)))
	@python3 dv/coverage/coverage.py --tests $(2)/tests.txt \
	  --out $(2) --jobs $$(COVERAGE_JOBS)
endef

$(eval $(call coverage_rules,coverage,$(COVERAGE_DIR),$(call default_build_tests,$(CI_TESTS))))
$(eval $(call coverage_rules,coverage-full,$(COVERAGE_FULL_DIR),$(TESTS)))
