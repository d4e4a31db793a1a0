# bottom-up synthesis of a whole build, unit by unit, and timing of the stitched netlist

STITCH_UNITS_FILE ?= syn/units.txt
STITCH_UNITS = $(shell awk '!/^[[:space:]]*(\#|$$)/' $(STITCH_UNITS_FILE))
# constraints of the stitched netlist, read after syn/anp.sdc
STITCH_SDC ?= $(if $(filter anp_top,$(TOP)),syn/whole.sdc)
STITCH_JOBS ?= 3
STITCH_THREADS ?= 2
# gatesyn or sta times the stitched netlist, none leaves it untimed
STITCH_TIMER ?= gatesyn
STITCH_PATHS ?= 2000
# nets of more cell loads get a tree of buffers in the timed copy, as layout gives them, 0 for none
STITCH_FANOUT ?= 16
# modules timed by their interface alone: the cells between their ports and their first or last registers
STITCH_MODELS ?=
# units whose sources, constraints and options are unchanged are taken from the last run
STITCH_REUSE ?= 1
STITCH_DIR := $(BUILD)/stitch/$(SYNTH_NAME)

.PHONY: synth-stitched
synth-stitched: $(DESIGN_LIST)
	@$(need_top)
	@mkdir -p $(STITCH_DIR)
	python3 tools/stitch.py --name '$(SYNTH_NAME)' --top $(TOP) \
	  --params '$(if $(filter default,$(SYNTH_BUILD)),,$(SYNTH_BUILD))' --units '$(STITCH_UNITS)' \
	  --design-list $(DESIGN_LIST) \
	  --libs '$(ASAP7_LIBS) $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)' \
	  --dont-use '$(ASAP7_DONT_USE)' --sdc syn/anp.sdc --whole-sdc '$(STITCH_SDC)' \
	  --dir $(STITCH_DIR) --unit-dir $(BUILD)/stitch/units --jobs $(STITCH_JOBS) \
	  --threads $(STITCH_THREADS) --effort $(SYNTH_EFFORT) --timer $(STITCH_TIMER) \
	  --paths $(STITCH_PATHS) --fanout $(STITCH_FANOUT) --models '$(STITCH_MODELS)' $(if $(filter 1,$(STITCH_REUSE)),--reuse)
