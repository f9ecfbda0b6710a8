# Maracay-BPU layout flow settings

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Design
# One block per run: mbp_top, or a unit alone where the top is too large.
export DESIGN_NAME ?= mbp_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v)
export SDC_FILE = $(SYN_DIR)/mbp_top.sdc

# Macros
# Only the macros that the netlist instantiates are read.
MACROS := $(sort $(shell grep -o '\bfake\(ram7\|regfile\)_[0-9]*x[0-9]*\b' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Keep 8 um beside the pin edge of every macro. With 2 um the macro placer
# turned the pin edges of FTQ register files toward the backs of others, 2 um
# away, which leaves little room for the 212 pins of an edge.
export MACRO_PLACE_HALO = 8 8
# Keep macro pins between the M5 tracks (syn/macro_tracks.tcl)
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_tracks.tcl
# The macros have no layout of their own in the platform.
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macro models have one corner, so both corners read the same ones.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Pack mbp_tage more tightly to shorten its clock tree. At 40 % its balanced
# tree ran from 340 to 377 ps at the slow corner, and the fast-corner setup of
# its latest inputs, whose delays carry the slow-corner latency, failed by 36 ps.
ifeq ($(DESIGN_NAME),mbp_tage)
export CORE_UTILIZATION ?= 55
endif
# Pack mbp_btb in the same way, so that its balanced tree stays near its row.
ifeq ($(DESIGN_NAME),mbp_btb)
export CORE_UTILIZATION ?= 55
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Let pins take every track, because the small units have over 2,000 pins
# on a die that the cells alone would make too small for them at every
# second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold with 10 ps in hand. Detailed routing took about 1.5 ps from the
# hold paths that global routing had just met.
export HOLD_SLACK_MARGIN ?= 10

# Repair setup with 60 ps in hand. The global-route estimate puts the clock
# tree 40 to 65 ps later at the slow corner than extraction does, so a path
# from an input port, whose launch does not move with the tree, loses about
# that much after the last repair. Hold buffers on such paths then take the
# setup slack that the estimate showed.
export SETUP_SLACK_MARGIN ?= 60

# Time the reset from clock tree synthesis on
export PRE_CTS_TCL = $(SYN_DIR)/time_reset.tcl

# Report setup and hold at each corner after extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/report_layout.tcl
