# layouts under OpenROAD-flow-scripts, with gatesyn netlists and laypnr as the flow's OpenROAD

PNR_LAYOUTS_FILE := syn/pnr/layouts.txt
PNR_HIERARCHY_FILE := syn/pnr/hierarchy.txt
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_SDC := $(CURDIR)/syn/anp.sdc
PNR_CORES ?= 4
PNR_ROUTER := $(shell command -v laypnr)
PNR_FLOW_TARGET ?= finish
# a passed layout keeps its final results and drops the databases of the
# stages before them, which take 20 GB for a reduced top; PNR_KEEP_STAGES=1 keeps them
PNR_KEEP_STAGES ?=
PNR_STAGE_FILES := [1-5]_*.odb 6_1_*.odb 6_1_merged.gds route.guide

layout_field = $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$1 == "$(1)" { $(2) }' $(PNR_LAYOUTS_FILE))
PNR_LAYOUTS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(PNR_LAYOUTS_FILE))

# modules kept by a layout, on any number of lines
pnr_kept = $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$1 == "$(1)" { $$1 = ""; print }' $(PNR_HIERARCHY_FILE))

# the layouts' own make calls get none of this make's variables
pnr_clean_env = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES

define pnr_rules
pnr_top.$(1) := $$(call layout_field,$(1),print $$$$2)
pnr_params.$(1) := $$(filter-out -,$$(call layout_field,$(1),$$$$1 = $$$$2 = ""; print))
pnr_dir.$(1) := $(abspath $(BUILD))/pnr/$(1)
pnr_netlist.$(1) := $$(pnr_dir.$(1))/synth/$$(pnr_top.$(1)).v
pnr_kept.$(1) := $$(strip $$(call pnr_kept,$(1)))
# kept modules are built where they stand with the ports of the text, and the
# router keeps their ports (link_design -hier, set_opt_config -keep_module_ports 1)
pnr_synth_hier.$(1) := $$(if $$(pnr_kept.$(1)),$$(foreach module,$$(pnr_kept.$(1)),--keep $$(module)) --in-place)
pnr_flow_hier.$(1) := $$(if $$(pnr_kept.$(1)),PRE_FLOORPLAN_TCL=$(CURDIR)/tools/keep_modules.tcl)

.PHONY: pnr-synth-$(1) pnr-$(1)
pnr-synth-$(1): $(DESIGN_LIST)
	@rm -rf $$(pnr_dir.$(1))/synth
	@mkdir -p $$(pnr_dir.$(1))/synth
	@echo "synthesis $(1): $$(pnr_top.$(1)) $$(pnr_params.$(1))"
	@gatesyn --top $$(pnr_top.$(1)) $$(addprefix -G ,$$(pnr_params.$(1))) \
	  $$(foreach lib,$$(ASAP7_LIBS),--lib $$(lib)) \
	  $$(foreach macro,$$(ASAP7_MACROS),--lib $$(ASAP7_DIR)/lib/NLDM/$$(macro).lib) \
	  $$(foreach cell,$$(ASAP7_DONT_USE),--dont-use '$$(cell)') \
	  --sdc $(PNR_SDC) --same-polarity --threads $(PNR_CORES) -D ANP_SYNTH_MACROS \
	  $$(pnr_synth_hier.$(1)) --stages $$(pnr_dir.$(1))/synth/stages --stat $$(pnr_dir.$(1))/synth/cells.txt \
	  -o $$(pnr_netlist.$(1)) -f $(DESIGN_LIST) > $$(pnr_dir.$(1))/synth/synth.log 2>&1 \
	  || { tail -40 $$(pnr_dir.$(1))/synth/synth.log; exit 1; }
	@grep -h "FLOW-04[012]" $$(pnr_dir.$(1))/synth/synth.log || tail -5 $$(pnr_dir.$(1))/synth/synth.log

pnr-$(1): pnr-synth-$(1)
	@echo "layout $(1): log in $$(pnr_dir.$(1))/flow.log"
	@cd $$(pnr_dir.$(1)) && rm -rf logs objects reports results time.txt flow.log
	@cd $$(pnr_dir.$(1)) && $$(pnr_clean_env) \
	  /usr/bin/time -f "layout $(1): %e s" -o $$(pnr_dir.$(1))/time.txt \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$$(pnr_dir.$(1)) DESIGN_NICKNAME=$(1) DESIGN_NAME=$$(pnr_top.$(1)) \
	  SYNTH_NETLIST_FILES=$$(pnr_netlist.$(1)) SDC_FILE=$(PNR_SDC) \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) $$(pnr_flow_hier.$(1)) $(PNR_FLOW_TARGET) \
	  > $$(pnr_dir.$(1))/flow.log 2>&1 \
	  || { tail -30 $$(pnr_dir.$(1))/flow.log; exit 1; }
	@cat $$(pnr_dir.$(1))/time.txt
	@python3 syn/pnr/report.py --build $(abspath $(BUILD))/pnr $(1) \
	  || { echo "layout $(1): misses the sign-off checks"; exit 1; }
	@$$(if $$(PNR_KEEP_STAGES),true,rm -f $$(addprefix $$(pnr_dir.$(1))/results/asap7/$(1)/base/,$$(PNR_STAGE_FILES)))
endef

$(foreach layout,$(PNR_LAYOUTS),$(eval $(call pnr_rules,$(layout))))

.PHONY: pnr pnr-synth pnr-report
# every layout, then the table of all of them
pnr: $(addprefix pnr-,$(PNR_LAYOUTS))
	python3 syn/pnr/report.py --build $(BUILD)/pnr $(PNR_LAYOUTS)
pnr-synth: $(addprefix pnr-synth-,$(PNR_LAYOUTS))
pnr-report:
	python3 syn/pnr/report.py --build $(BUILD)/pnr $(PNR_LAYOUTS)
