# tool commands for the top Makefile

NPROC := $(shell nproc)
TOP ?= anp_top
DESIGN_LIST ?= $(BUILD)/anp.f
CHECKER_LIST ?= $(BUILD)/anp_chk.f
LINT_BUILDS ?= default NUM_LANES=1 SOFT_OUTPUT=0 QAM256=0 LLR_W=4 GROUPS_PER_BANK=65536 QAM1024=1 \
  LAYERS_MAX=8 LAYERS_MAX=8,QAM1024=1 LAYERS_MAX=8,NUM_LANES=1,SOFT_OUTPUT=0,QAM256=0,KMAX=8 \
  PRIOR_INPUT=1 PRIOR_INPUT=1,QAM1024=1 PRIOR_INPUT=1,LAYERS_MAX=8

# simulation of one test, see tools/run_test.sh
run_test = TEST_NAME='$(1)' TEST_DIR='$(BUILD)/test/$(1)' TEST_LIST='$($(1).f)' \
  TEST_TOP='$($(1).top)' TEST_SEED='$($(1).seed)' TEST_PARAMS='$($(1).params)' \
  TEST_PLUSARGS='$($(1).plusargs)' TEST_GEN='$(subst ','\'',$($(1).gen))' \
  TEST_DUT='$($(1).dut)' tools/run_test.sh

need_top = if ! grep -qsw "module $(TOP)" $$(cat $(DESIGN_LIST)); then \
  echo "no module $(TOP) in $(DESIGN_LIST)" >&2; exit 1; fi

# lint, one target per build so that builds run in parallel
LINT_TARGETS := $(addprefix lint-,$(LINT_BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(LINT_BUILDS))
param_space := $(subst x, ,x)
param_comma := ,
build_params = $(if $(filter default,$(1)),,-G$(2)$(subst $(param_comma), -G$(2),$(1)))

.PHONY: lint $(LINT_TARGETS)
lint: $(LINT_TARGETS)
$(LINT_TARGETS): lint-%: $(DESIGN_LIST) $(CHECKER_LIST)
	@$(need_top)
	@mkdir -p $(BUILD)/lint
	@status=0; log=$(BUILD)/lint/verilator_$*.log; \
	if verilator --lint-only -Wall --timing --top-module $(TOP) $(call build_params,$*,) \
	    $(LINT_WAIVERS) -f $(DESIGN_LIST) -f $(CHECKER_LIST) > $$log 2>&1; then \
	  echo "lint verilator $*: clean"; \
	else echo "lint verilator $*: FAILED"; cat $$log; status=1; fi; \
	log=$(BUILD)/lint/slang_$*.log; \
	if slang --quiet -Werror --top $(TOP) $(call build_params,$*,$(param_space)) \
	    -f $(DESIGN_LIST) -f $(CHECKER_LIST) > $$log 2>&1; then \
	  echo "lint slang $*: clean"; \
	else echo "lint slang $*: FAILED"; cat $$log; status=1; fi; \
	exit $$status

# elaboration for synthesis: no latches, loops, undriven or multiply driven nets
.PHONY: elab $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)
$(ELAB_TARGETS): elab-%: $(DESIGN_LIST)
	@$(need_top)
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/$*.log; \
	if gatesyn lint --top $(TOP) --rules chip --no-latches $(call build_params,$*,$(param_space)) \
	    -f $(DESIGN_LIST) > $$log 2>&1; then \
	  echo "elab $*: clean"; \
	else echo "elab $*: FAILED"; cat $$log; exit 1; fi

# synthesis at the slow corner, with arrays over 4,096 bits on macros
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACROS := fakeram_32x46 fakeram_64x20 fakeram7_64x21 fakeram_64x22 fakeram7_64x25 \
  fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
  fakeram_256x64 fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# one build a run, named by its parameter overrides (default, NUM_LANES=1, ...)
SYNTH_BUILD ?= default
SYNTH_THREADS ?= $(NPROC)
SYNTH_EFFORT ?= medium
# modules built once with the ports of the text, for a build too large to flatten
SYNTH_KEEP ?=
synth_space := $(subst ,, )
SYNTH_NAME := $(if $(filter anp_top,$(TOP)),,$(TOP)-)$(subst =,_,$(subst $(synth_space),-,$(strip $(SYNTH_BUILD))))
SYNTH_PARAMS := $(if $(filter default,$(SYNTH_BUILD)),,$(addprefix -G ,$(SYNTH_BUILD)))
SYNTH_DIR := $(BUILD)/synth/$(SYNTH_NAME)

# the standard cells go first, because the first library sets the time unit (ps)
.PHONY: synth
synth: $(DESIGN_LIST)
	@$(need_top)
	@mkdir -p $(SYNTH_DIR)
	gatesyn --top $(TOP) $(SYNTH_PARAMS) \
	  $(foreach lib,$(ASAP7_LIBS),--lib $(lib)) \
	  $(foreach macro,$(ASAP7_MACROS),--lib $(ASAP7_DIR)/lib/NLDM/$(macro).lib) \
	  $(foreach cell,$(ASAP7_DONT_USE),--dont-use '$(cell)') \
	  --sdc syn/anp.sdc --same-polarity --threads $(SYNTH_THREADS) --effort $(SYNTH_EFFORT) \
	  $(foreach module,$(SYNTH_KEEP),--keep $(module)) $(if $(SYNTH_KEEP),--keep-ports) \
  -D ANP_SYNTH_MACROS \
	  --stages $(SYNTH_DIR)/stages --stat $(SYNTH_DIR)/cells.txt \
	  -o $(SYNTH_DIR)/$(TOP).v -f $(DESIGN_LIST) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -h "FLOW-04[012]" $(SYNTH_DIR)/synth.log || tail -5 $(SYNTH_DIR)/synth.log
