PNR_SETTINGS_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# design, given on the make command line
export PLATFORM = asap7
export DESIGN_NAME ?= anp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export SDC_FILE ?= $(PNR_SETTINGS_DIR)/../anp.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros of the ram wrappers
PNR_MACROS = fakeram_32x46 fakeram_64x20 fakeram7_64x21 fakeram_64x22 fakeram7_64x25 \
  fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
  fakeram_256x64 fakeram_256x128 fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the macros have no GDS of their own, so their cells stay empty in the merged GDS
export GDS_ALLOW_EMPTY = fake.*

# unit boundaries kept from synthesis to the final netlist, so that the
# routed top can be proved unit by unit
ifneq ($(filter $(DESIGN_NICKNAME),top_small top_small_prior),)
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
# The tie fanout repair of the floorplan lost the buffers from a module's tie
# cell to its constant output ports, which left those ports of the matrix
# store and the search lane without a driver while the next unit reads them.
# Without it each module keeps the one tie cell of its synthesized netlist,
# and both reduced tops pass at WC and BC with no DRC violation.
export SKIP_REPAIR_TIE_FANOUT = 1
endif

# The port delays are counted from the tree in post_cts.tcl, which the flow
# runs after its own repair, so that repair is skipped and run in the hook once
# the ports are timed.
export SKIP_CTS_REPAIR_TIMING = 1

# floorplan and placement
# The 8-layer store's 120 macros of 256 x 256 bits, with the default 2 um
# halo, left channels whose global route still overflowed on 166,000 gcell
# edges after 30 iterations. A 4 um halo gives the wires between the macros
# room and routes at 45%. A 30% die with the same halo routed as well but
# missed setup at WC, from the longer wires.
ifneq ($(filter $(DESIGN_NICKNAME),matrix_store_full_l8),)
export MACRO_PLACE_HALO = 4 4
endif
export MACRO_PLACE_HALO ?= 2 2
# The 8-layer dispatcher's 40 macros of 128 x 64 bits have their pins on
# every M4 track of one edge. The macro placer set pin edges face to face
# across 5 um and off the M5 tracks, which left 3,596 DRC violations after
# routing, and a 4 or 6 um halo or a 20% die 5,000 to 6,000. A fixed grid
# with every pin edge facing open channel routes clean.
ifneq ($(filter $(DESIGN_NICKNAME),dispatch_l8),)
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)/dispatch_l8_macros.tcl
endif
# The default-size matrix store (both entry widths) is almost all macros, and at 45% its die of
# 594 um gave a clock tree of up to 0.81 ns. With the ports timed from the
# ideal clock and 50 ps of hold uncertainty, an input path then missed setup
# at WC by 99 ps and the read register hold by 7 ps. The smaller die shortens
# the tree. It has not been laid out at 45% with the ports timed from the tree since.
ifneq ($(filter $(DESIGN_NICKNAME),matrix_store_full matrix_store_full_q1024 matrix_store_full_prior),)
export CORE_UTILIZATION = 60
endif
# The dispatchers have 9,408 pins (9,600 with 1024-QAM and 10,176 with 8
# layers), since the vector type carries the prior fields in every build, more
# than every track of the edges of their die at 45% holds, so their die is
# grown.
ifneq ($(filter $(DESIGN_NICKNAME),dispatch dispatch_q1024 dispatch_prior dispatch_l8),)
export CORE_UTILIZATION = 25
endif
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.62

# The 8-layer QR column steps, and the dispatchers and rotation units of the
# 4-layer builds, have more ports than every second track of their die edges
# holds, so their pins may sit on every track.
ifneq ($(filter $(DESIGN_NICKNAME),qr_step0_l8 qr_step7_l8 dispatch dispatch_q1024 dispatch_prior rotate rotate_q1024 rotate_prior),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# The 8-layer dispatcher's 10,176 pins on every track of M4 and M5 left 522
# V3 cut spacing violations between neighbouring pins at the die edge, and the
# 8-layer rotation unit's 8,536 pins fill 97% of every second track. Both put
# their pins on every second track of two layers in each direction.
ifneq ($(filter $(DESIGN_NICKNAME),dispatch_l8 rotate_l8),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# hold margin in ps
# The reduced top and the first QR column step missed hold at BC by a few ps
# after routing with no margin, so their repair keeps 20 ps in hand. Both were
# seen with the ports timed from the ideal clock. The other units keep none,
# because the extra buffers of a margin congest the macro edges of the
# dispatcher.
ifneq ($(filter $(DESIGN_NICKNAME),top_small top_small_prior qr_step0),)
export HOLD_SLACK_MARGIN = 20
endif
export HOLD_SLACK_MARGIN ?= 0

# hooks
# the post-tree hook reads the port delay values from the constraints file
export BLOCK_SDC_FILE = $(SDC_FILE)
export POST_CTS_TCL = $(PNR_SETTINGS_DIR)/post_cts.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)/corners.tcl
