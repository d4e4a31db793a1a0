# netlist equivalence (eqcheck) and gate-level simulation (poppy)

EQUIV_LAYOUTS_FILE ?= syn/pnr/layouts.txt
EQUIV_PNR_DIR ?= $(BUILD)/pnr
EQUIV_WALL_S ?= 3600
EQUIV_THREADS ?= 2
EQUIV_RSS_GB ?= 8
EQUIV_CLOCKS ?= clk
# checks of these tops start from a reset, so that registers re-encoded by
# synthesis need not match the RTL in states that no reset reaches
EQUIV_RESET_TOPS ?= anp_top
EQUIV_RESET ?= rst_n=0
EQUIV_RESET_CYCLES ?= 2
# what a register that the reset leaves unset may hold, empty for the checker's default
EQUIV_UNSET_REGISTERS ?=
EQUIV_LIBS := $(ASAP7_LIBS) $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)

EQUIV_HIERARCHY_FILE ?= syn/pnr/hierarchy.txt
EQUIV_UNIT_WALL_S ?= 1800
EQUIV_JOBS ?= 1
EQUIV_DEPTH ?= 2
EQUIV_SPLIT ?=
EQUIV_ONLY ?=
# listed input bits that the layout may leave without a source
EQUIV_UNREAD ?= lint/unread_inputs.txt

equiv_layouts := $(if $(wildcard $(EQUIV_LAYOUTS_FILE)), \
  $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(EQUIV_LAYOUTS_FILE)))
equiv_field = $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$1 == "$(1)" { $(2) }' $(EQUIV_LAYOUTS_FILE))

# $(1) name, $(2) top, $(3) parameters, $(4) netlist, $(5) stages folder, $(6) work folder
equiv_run = EQUIV_NAME='$(1)' EQUIV_TOP='$(2)' EQUIV_PARAMS='$(3)' EQUIV_NETLIST='$(4)' \
  EQUIV_STAGES='$(5)' EQUIV_DIR='$(6)' EQUIV_DESIGN_LIST='$(DESIGN_LIST)' \
  EQUIV_LIBS='$(EQUIV_LIBS)' EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_THREADS='$(EQUIV_THREADS)' \
  EQUIV_RSS_GB='$(EQUIV_RSS_GB)' EQUIV_CLOCKS='$(EQUIV_CLOCKS)' \
  EQUIV_RESET='$(if $(filter $(2),$(EQUIV_RESET_TOPS)),$(EQUIV_RESET))' \
  EQUIV_RESET_CYCLES='$(EQUIV_RESET_CYCLES)' EQUIV_UNSET_REGISTERS='$(EQUIV_UNSET_REGISTERS)' tools/equiv.sh

# modules that a layout keeps, on any number of lines
equiv_kept = $(strip $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$1 == "$(1)" { $$1 = ""; print }' $(EQUIV_HIERARCHY_FILE)))

# a netlist that keeps these modules is proved unit by unit, see tools/equiv_units.py
# $(1) name, $(2) top, $(3) parameters, $(4) netlist, $(5) kept modules, $(6) work folder,
# $(7) build of the unread-input list
equiv_units_run = EQUIV_THREADS='$(EQUIV_THREADS)' EQUIV_RSS_GB='$(EQUIV_RSS_GB)' \
  EQUIV_CLOCKS='$(EQUIV_CLOCKS)' EQUIV_RESET_CYCLES='$(EQUIV_RESET_CYCLES)' \
  python3 tools/equiv_units.py --name '$(1)' --top '$(2)' --params '$(3)' --netlist '$(4)' \
  --kept '$(5)' --dir '$(6)' --libs '$(EQUIV_LIBS)' --design-list '$(DESIGN_LIST)' \
  --reset '$(if $(filter $(2),$(EQUIV_RESET_TOPS)),$(EQUIV_RESET))' --top-wall $(EQUIV_WALL_S) \
  --unit-wall $(EQUIV_UNIT_WALL_S) --jobs $(EQUIV_JOBS) --max-depth $(EQUIV_DEPTH) \
  --split '$(EQUIV_SPLIT)' --only '$(EQUIV_ONLY)' --unread '$(EQUIV_UNREAD)' --build '$(7)'

# $(1) name, $(2) top, $(3) parameters, $(4) netlist, $(5) stages folder, $(6) work folder, $(7) kept modules,
# $(8) build of the unread-input list
equiv_any = $(if $(7),$(call equiv_units_run,$(1),$(2),$(3),$(4),$(7),$(6),$(8)),$(call equiv_run,$(1),$(2),$(3),$(4),$(5),$(6)))

# the routed netlist against the layout's own synthesized netlist, gate to gate
EQUIV_GATE_MODE ?= strict
# $(1) name, $(2) top, $(3) reference netlist, $(4) netlist, $(5) work folder
equiv_gate_run = EQUIV_NAME='$(1)' EQUIV_TOP='$(2)' EQUIV_GOLDEN='$(3)' EQUIV_NETLIST='$(4)' EQUIV_UNSET_REGISTERS= \
  EQUIV_DIR='$(5)' EQUIV_MODE='$(EQUIV_GATE_MODE)' EQUIV_DESIGN_LIST='$(DESIGN_LIST)' \
  EQUIV_LIBS='$(EQUIV_LIBS)' EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_THREADS='$(EQUIV_THREADS)' \
  EQUIV_RSS_GB='$(EQUIV_RSS_GB)' EQUIV_CLOCKS='$(EQUIV_CLOCKS)' tools/equiv.sh

# both steps run, also past a failure, and both have to pass
# $(1) name, $(2) work folder
equiv_two_step_result = { \
  for step in routed synth; do \
    echo "$$step $$(cat $(2)/$$step/result 2>/dev/null || echo 'exit=1 no result')"; \
  done; } > $(2)/steps.txt; \
  if [ $$status -eq 0 ]; then verdict="equivalent in two steps"; else verdict="not proved in two steps"; fi; \
  { echo "exit=$$status seconds=$$((SECONDS - start)) verdict=$$verdict"; cat $(2)/steps.txt; } > $(2)/result; \
  echo "equiv $(1) two steps: $$verdict, see $(2)/result"; exit $$status

# routed netlist against the RTL, and the layout's synthesized netlist on its own
define equiv_rules
equiv_top.$(1) := $$(call equiv_field,$(1),print $$$$2)
equiv_params.$(1) := $$(filter-out -,$$(call equiv_field,$(1),$$$$1 = $$$$2 = ""; print))
equiv_routed.$(1) := $(EQUIV_PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v
equiv_synth.$(1) := $(EQUIV_PNR_DIR)/$(1)/synth/$$(equiv_top.$(1)).v
equiv_stages.$(1) := $(EQUIV_PNR_DIR)/$(1)/synth/stages
equiv_kept.$(1) := $$(call equiv_kept,$(1))

.PHONY: equiv-$(1) equiv-synth-$(1) equiv-two-step-$(1)
equiv-$(1): $(DESIGN_LIST)
	@$$(call equiv_any,$(1),$$(equiv_top.$(1)),$$(equiv_params.$(1)),$$(equiv_routed.$(1)),$$(equiv_stages.$(1)),$(BUILD)/equiv/$(1),$$(equiv_kept.$(1)),$(1))

equiv-synth-$(1): $(DESIGN_LIST)
	@$$(call equiv_any,$(1)-synth,$$(equiv_top.$(1)),$$(equiv_params.$(1)),$$(equiv_synth.$(1)),$$(equiv_stages.$(1)),$(BUILD)/equiv/$(1)-synth,$$(equiv_kept.$(1)),$(1))

equiv-two-step-$(1): $(DESIGN_LIST)
	@rm -rf $(BUILD)/equiv/$(1)-two-step
	@mkdir -p $(BUILD)/equiv/$(1)-two-step
	@start=$$$$SECONDS; status=0; \
	$$(call equiv_gate_run,$(1)-routed,$$(equiv_top.$(1)),$$(equiv_synth.$(1)),$$(equiv_routed.$(1)),$(BUILD)/equiv/$(1)-two-step/routed) || status=1; \
	$$(call equiv_any,$(1)-synth,$$(equiv_top.$(1)),$$(equiv_params.$(1)),$$(equiv_synth.$(1)),$$(equiv_stages.$(1)),$(BUILD)/equiv/$(1)-two-step/synth,$$(equiv_kept.$(1)),$(1)) || status=1; \
	$$(call equiv_two_step_result,$(1),$(BUILD)/equiv/$(1)-two-step)
endef

$(foreach layout,$(equiv_layouts),$(eval $(call equiv_rules,$(layout))))

# every layout, also past a failure, then one line each
.PHONY: equiv
equiv: $(DESIGN_LIST)
	@[ -n "$(equiv_layouts)" ] || { echo "equiv: no layouts in $(EQUIV_LAYOUTS_FILE)"; exit 1; }
	@status=0; for layout in $(equiv_layouts); do \
	  $(MAKE) --no-print-directory equiv-$$layout || status=1; done; \
	echo "equiv summary:"; \
	for layout in $(equiv_layouts); do \
	  printf '  %-18s %s\n' $$layout "$$(cat $(BUILD)/equiv/$$layout/result 2>/dev/null || echo 'exit=1 no result')"; \
	done; exit $$status

# gate-level test of a reduced top, synthesized like the layout GATE_LAYOUT
GATE_LAYOUT ?= top_small
GATE_PARAMS ?= $(filter-out -,$(call equiv_field,$(GATE_LAYOUT),$$1 = $$2 = ""; print))
GATE_CASE ?= k1
GATE_SEED ?= 301
GATE_PLUSARGS ?= +gap_pct=20 +ready_pct=70
GATE_DIR := $(BUILD)/gate/$(GATE_LAYOUT)
GATE_SYNTH_DIR := $(GATE_DIR)/synth
GATE_CELL_MODELS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

# the same modules as the layout keep their boundaries
gate_kept := $(call equiv_kept,$(GATE_LAYOUT))
gate_synth_hier := $(if $(gate_kept),$(foreach module,$(gate_kept),--keep $(module)) --in-place)

.PHONY: gate-synth gate-equiv gate-test gate-test-rtl gate-test-routed
gate-synth: $(DESIGN_LIST)
	@[ -n "$(call equiv_field,$(GATE_LAYOUT),print)" ] || { echo "gate-synth: no layout $(GATE_LAYOUT) in $(EQUIV_LAYOUTS_FILE)"; exit 1; }
	@rm -rf $(GATE_SYNTH_DIR)
	@mkdir -p $(GATE_SYNTH_DIR)
	@echo "synthesis of $(TOP) $(GATE_PARAMS)"
	@/usr/bin/time -f "synthesis: %e s" -o $(GATE_SYNTH_DIR)/time.txt \
	  gatesyn --top $(TOP) $(addprefix -G ,$(GATE_PARAMS)) \
	  $(foreach lib,$(ASAP7_LIBS),--lib $(lib)) \
	  $(foreach macro,$(ASAP7_MACROS),--lib $(ASAP7_DIR)/lib/NLDM/$(macro).lib) \
	  $(foreach cell,$(ASAP7_DONT_USE),--dont-use '$(cell)') \
	  --sdc syn/anp.sdc --same-polarity --threads $(EQUIV_THREADS) -D ANP_SYNTH_MACROS \
	  $(gate_synth_hier) --stages $(GATE_SYNTH_DIR)/stages --stat $(GATE_SYNTH_DIR)/cells.txt \
	  -o $(GATE_SYNTH_DIR)/$(TOP).v -f $(DESIGN_LIST) > $(GATE_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(GATE_SYNTH_DIR)/synth.log; exit 1; }
	@grep -h "FLOW-040" $(GATE_SYNTH_DIR)/synth.log; cat $(GATE_SYNTH_DIR)/time.txt

gate-equiv: $(DESIGN_LIST)
	@$(call equiv_any,gate,$(TOP),$(GATE_PARAMS),$(GATE_SYNTH_DIR)/$(TOP).v,$(GATE_SYNTH_DIR)/stages,$(GATE_DIR)/equiv,$(gate_kept),$(GATE_LAYOUT))

gate_run = GATE_NETLIST='$(1)' GATE_OUT='$(2)' GATE_TOP='$(TOP)' GATE_PARAMS='$(GATE_PARAMS)' \
  GATE_CASE='$(GATE_CASE)' GATE_SEED='$(GATE_SEED)' GATE_PLUSARGS='$(GATE_PLUSARGS)' \
  GATE_CELL_MODELS='$(GATE_CELL_MODELS)' GATE_DESIGN_LIST='$(DESIGN_LIST)' tools/gate_sim.sh

gate-test: gate-synth
	@$(call gate_run,$(GATE_SYNTH_DIR)/$(TOP).v,$(GATE_DIR)/test)

# the same harness on the RTL, from X as well
gate-test-rtl: $(DESIGN_LIST)
	@$(call gate_run,,$(GATE_DIR)/test-rtl)

# the routed netlist of the layout with the same build
gate-test-routed: $(DESIGN_LIST)
	@$(call gate_run,$(EQUIV_PNR_DIR)/$(GATE_LAYOUT)/results/asap7/$(GATE_LAYOUT)/base/6_final.v,$(GATE_DIR)/test-routed)
