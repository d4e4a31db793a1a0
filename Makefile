SHELL := /bin/bash
BUILD := build
AREAS := common regs front qr search back
AREA_LISTS := $(foreach area,$(AREAS),rtl/$(area)/$(area).f)
CHECKER_LISTS := $(foreach area,$(AREAS),rtl/$(area)/$(area)_chk.f)
TESTS :=
LINT_WAIVERS := lint/verilator.vlt

# a gen command sees the test's build folder as the shell variable TEST_DIR
TEST_DIR := $$TEST_DIR

.PHONY: all
all: lint test elab

include tools/tools.mk $(filter-out tools/tools.mk,$(sort $(wildcard tools/*.mk)))
include $(wildcard dv/*/tests.mk dv/*/*/tests.mk)

# input bits of the kept modules that no logic reads, each with a row in lint/unread_inputs.txt
define unread_rule
.PHONY: $(1)
$(1): $$(BUILD)/anp.f
	@mkdir -p $$(BUILD)/lint
	@if python3 lint/unread_inputs.py --design $$(BUILD)/anp.f --out $$(BUILD)/lint/$(1) $(2) \
	    > $$(BUILD)/lint/$(1).log 2>&1; then \
	  echo "$(1): clean"; \
	else echo "$(1): FAILED"; cat $$(BUILD)/lint/$(1).log; exit 1; fi
endef

$(eval $(call unread_rule,lint-unread,))
$(eval $(call unread_rule,lint-unread-full,--full))
lint: lint-unread

# the reduced top of the a-priori input build, laid out beside top_small
$(eval $(call unread_rule,lint-unread-top-prior,--layout top_small_prior --build top_small_prior))
$(eval $(call unread_rule,lint-unread-top-prior-full,--full --layout top_small_prior --build top_small_prior))
lint: lint-unread-top-prior
lint-unread-full: lint-unread-top-prior-full

# the 8-layer builds stay out of lint, they need three times the processor time of its default,
# 1024-QAM and top_small builds
$(eval $(call unread_rule,lint-unread-l8,--build l8 --build q1024_l8))
$(eval $(call unread_rule,lint-unread-l8-full,--full --build l8 --build q1024_l8))

# a build that cannot be made must stop elaboration with its message
# refuse_build: log name, parameter overrides, message
define refuse_build
	@log=$(BUILD)/elab/$(1).log; \
	if verilator --lint-only --timing --top-module anp_top $(addprefix -G,$(2)) \
	    $(LINT_WAIVERS) -f $(BUILD)/anp.f > $$log 2>&1; then \
	  echo "elab-refuse: FAILED, $(2) elaborated"; exit 1; \
	elif grep -q "$(3)" $$log; then \
	  echo "elab-refuse: $(2) stopped with its message"; \
	else echo "elab-refuse: FAILED, stopped without the message"; cat $$log; exit 1; fi
endef

.PHONY: elab-refuse
elab-refuse: $(BUILD)/anp.f
	@mkdir -p $(BUILD)/elab
	$(call refuse_build,refuse,QAM1024=1 QAM256=0,QAM1024 needs QAM256)
	$(call refuse_build,refuse_layers,LAYERS_MAX=6,LAYERS_MAX must be 4 or 8)
	$(call refuse_build,refuse_prior,PRIOR_INPUT=1 SOFT_OUTPUT=0,PRIOR_INPUT needs SOFT_OUTPUT)
elab: elab-refuse

# flattened file lists
.PHONY: FORCE
FORCE:

list_body = grep -hv '^[[:space:]]*\(\#\|//\|$$\)' $(1)

$(BUILD)/anp.f: FORCE
	@mkdir -p $(@D)
	@for list in $(AREA_LISTS); do \
	  [ -f $$list ] || { echo "missing file list $$list" >&2; exit 1; }; done
	@[ -f rtl/anp_pkg.sv ] || echo "warning: rtl/anp_pkg.sv is missing" >&2
	@[ -f rtl/anp_top.sv ] || echo "warning: rtl/anp_top.sv is missing" >&2
	@{ ls rtl/anp_pkg.sv 2>/dev/null; $(call list_body,$(AREA_LISTS)); \
	  ls rtl/anp_top.sv 2>/dev/null; } > $@.$$$$.tmp; mv $@.$$$$.tmp $@

$(BUILD)/anp_chk.f: FORCE
	@mkdir -p $(@D)
	@for list in $(CHECKER_LISTS); do \
	  [ -f $$list ] || { echo "missing file list $$list" >&2; exit 1; }; done
	@{ $(call list_body,$(CHECKER_LISTS)); } > $@.$$$$.tmp; mv $@.$$$$.tmp $@

# tests
test_area = $(word 2,$(subst /, ,$($(1).f)))
area_tests = $(foreach test,$(TESTS),$(if $(filter $(1),$(call test_area,$(test))),$(test)))
summarize = python3 dv/summarize.py --build $(BUILD)/test --known dv/known_failing.txt

define test_rules
.PHONY: run-$(1) test-$(1) build-$(1)
run-$(1):
	@echo "run $(1)"
	@$$(call run_test,$(1))
build-$(1):
	@TEST_BUILD_ONLY=1 $$(call run_test,$(1)) && grep -qx "exit=0" $(BUILD)/test/$(1)/result
test-$(1): run-$(1)
	@$$(summarize) $(1)
endef

define area_rules
.PHONY: test-area-$(1)
test-area-$(1): $$(addprefix run-,$$(call area_tests,$(1)))
	@$$(summarize) $$(call area_tests,$(1))
endef

$(foreach test,$(TESTS),$(eval $(call test_rules,$(test))))
$(foreach area,$(sort $(AREAS) $(foreach test,$(TESTS),$(call test_area,$(test)))), \
  $(eval $(call area_rules,$(area))))

# tests declared with .ci := no run in test-full and coverage-full but not in CI
ci_mark = $(strip $($(1).ci))
CI_TESTS := $(foreach test,$(TESTS),$(if $(call ci_mark,$(test)),,$(test)))
ci_bad_marks := $(strip $(foreach test,$(TESTS),$(if $(filter-out no,$(call ci_mark,$(test))),$(test))))
ifneq ($(ci_bad_marks),)
$(error .ci takes only no: $(foreach test,$(ci_bad_marks),$(test).ci=$(call ci_mark,$(test))))
endif

.PHONY: test test-full
test: $(addprefix run-,$(CI_TESTS))
	@$(summarize) $(CI_TESTS)
test-full: $(addprefix run-,$(TESTS))
	@$(summarize) $(TESTS)

.PHONY: clean
clean:
	rm -rf $(BUILD)/test $(BUILD)/lint $(BUILD)/elab $(BUILD)/synth $(BUILD)/anp.f $(BUILD)/anp_chk.f

# proofs, one make target per task so that they run in parallel
FORMAL_TASKS := sorter.prove sorter.prove_c4 sorter.prove_prior rank.prove reorder.prove config.prove config.prove_read \
  config.prove_fill config.bmc
# the prior sorter with 4 children a parent stays out of the per-landing checks, its base case takes about
# 1.6 hours, and so does the rank sort's proof with the checker's count of each output entry, which takes
# about 43 minutes; rank.prove proves the rank sort of 4 children a parent alone
FORMAL_SLOW_TASKS := sorter.prove_prior_c4 rank.prove_each
FORMAL_COVER_TASKS := sorter.cover rank.cover reorder.cover config.cover

define formal_rules
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p $(BUILD)/formal
	@if sby -f --prefix $(BUILD)/formal/$(1) \
	    dv/formal/$(word 1,$(subst ., ,$(1)))/$(word 1,$(subst ., ,$(1))).sby \
	    $(word 2,$(subst ., ,$(1))) > $(BUILD)/formal/$(1).log 2>&1 \
	    && grep -q "DONE (PASS" $(BUILD)/formal/$(1).log; then \
	  echo "formal $(1): passed"; \
	else echo "formal $(1): FAILED, see $(BUILD)/formal/$(1).log"; exit 1; fi
endef

$(foreach task,$(FORMAL_TASKS) $(FORMAL_SLOW_TASKS) $(FORMAL_COVER_TASKS),$(eval $(call formal_rules,$(task))))

.PHONY: formal formal-cover formal-slow
formal: $(addprefix formal-,$(FORMAL_TASKS))
formal-cover: $(addprefix formal-,$(FORMAL_COVER_TASKS))
formal-slow: $(addprefix formal-,$(FORMAL_SLOW_TASKS))

# model accuracy against a floating-point K-best, outside the per-landing checks
.PHONY: accuracy
accuracy:
	@mkdir -p $(BUILD)/model
	python3 dv/model/accuracy.py
include dv/coverage/coverage.mk

# one-line RTL mutants of the units marked for CI, see dv/mutants/mutants.tsv
.PHONY: mutants
mutants:
	python3 dv/mutants/mutants.py run

# eqy proofs of the mutants marked equivalent, see dv/mutants/equiv
.PHONY: mutants-equiv
mutants-equiv:
	python3 dv/mutants/mutants.py equiv
