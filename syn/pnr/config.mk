# =============================================================================
# config.mk : layout settings of one unit on ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================
# The unit and its synthesized netlist come from the make call, so that one
# file serves every unit.
ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME is not set)
endif
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES is not set)
endif

PNR_SETTINGS := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NAME
export SYNTH_NETLIST_FILES
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(PNR_SETTINGS)yf_pnr.sdc

# The SDC leaves the reset untimed until its net is buffered. The clock tree
# stage times it again before its own repair.
export PRE_CTS_TCL     = $(PNR_SETTINGS)reset_timing.tcl
export POST_CTS_TCL    = $(PNR_SETTINGS)hold_repair.tcl

# Worst slack of each sign-off corner and the unrouted nets, for the report
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS)signoff.tcl

# =============================================================================
# RAM macros
# =============================================================================
PNR_MACROS = \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Corners
# =============================================================================
# Setup and hold are signed off at both corners. The macros have one Liberty
# file for both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================
# Units whose pins need a larger die than their cells take a lower
# utilisation from this table.
PNR_UTILIZATION_yf_brd_win_stage4 = 16
PNR_UTILIZATION_yf_gang           = 35
PNR_UTILIZATION_yf_brd_win_soft   = 12
PNR_UTILIZATION_yf_brd_win_banks  = 30

# A die four times as high as it is wide has a quarter more edge than a
# square of the same area. The clock pin of such a die is held halfway up
# its left edge, because the tree grows from that pin and a pin near a
# corner would reach the far end of the die through the whole length.
PNR_ASPECT_RATIO_yf_brd_win_soft  = 4
PNR_ASPECT_RATIO_yf_brd_win_banks = 4

# On a die sized by its pins the cells are spread, not packed around the
# middle, so that the wires from the pins enter the logic gradually.
PNR_PLACE_DENSITY_yf_brd_win_soft = 0.35

export CORE_UTILIZATION  ?= $(or $(PNR_UTILIZATION_$(DESIGN_NAME)),50)
export CORE_ASPECT_RATIO  = $(or $(PNR_ASPECT_RATIO_$(DESIGN_NAME)),1)
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= $(or $(PNR_PLACE_DENSITY_$(DESIGN_NAME)),0.60)

ifneq ($(PNR_ASPECT_RATIO_$(DESIGN_NAME)),)
  export PRE_IO_PLACEMENT_TCL = $(PNR_SETTINGS)clock_pin.tcl
endif

# =============================================================================
# Repair
# =============================================================================
# Hold is repaired on estimated wires, and routing can take a few ps back, so
# the repairs aim at 5 ps of hold slack.
export HOLD_SLACK_MARGIN = 5

# =============================================================================
# Pins
# =============================================================================
# The framer parts have some 10,000 pins on a core sized by their cells, so
# pins use two layers in each direction at one track apart.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
