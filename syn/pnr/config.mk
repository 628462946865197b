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

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(PNR_BLOCK_LEFS)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_GDS   = $(PNR_BLOCK_GDS)
export GDS_ALLOW_EMPTY  = fake.*

# The 160 macros of the staircase banks bring all 512 data pins out on one
# edge, and with the default halo the macro placer found far too few tracks
# between them. They get wide gaps beside each macro for the wires to leave
# and narrower ones above and below, where no pins lie.
PNR_MACRO_HALO_yf_stc_win_banks = 10 5

export MACRO_PLACE_HALO = $(or $(PNR_MACRO_HALO_$(DESIGN_NAME)),2 2)

# =============================================================================
# Blocks
# =============================================================================
# A unit that holds other units takes them as blocks from their own layouts,
# with an abstract LEF, a timing model per corner and the final GDS of each,
# given by the make call. The macro placer cannot put the pins of such a
# block on the tracks, so each unit with blocks places them itself by the
# script of this table. Its power grid leaves the supply pins of the blocks
# alone (pdn_blocks.tcl).
PNR_BLOCK_LEFS    ?=
PNR_BLOCK_LIBS_WC ?=
PNR_BLOCK_LIBS_BC ?=
PNR_BLOCK_GDS     ?=

PNR_BLOCK_PLACEMENT_yf_rxfrm = $(PNR_SETTINGS)rxfrm_blocks.tcl

ifneq ($(strip $(PNR_BLOCK_LEFS)),)
  export MACRO_PLACEMENT_TCL = $(PNR_BLOCK_PLACEMENT_$(DESIGN_NAME))
  export PDN_TCL             = $(PNR_SETTINGS)pdn_blocks.tcl
endif

# =============================================================================
# Corners
# =============================================================================
# Setup and hold are signed off at both corners. The macros have one Liberty
# file for both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BLOCK_LIBS_BC)

# =============================================================================
# Floorplan and placement
# =============================================================================
# Units whose pins or macro wires need a larger die than their cells take a
# lower utilisation from this table. The framer shell needs room for the
# wires between its blocks and the edges.
PNR_UTILIZATION_yf_brd_win_stage4 = 16
PNR_UTILIZATION_yf_gang           = 35
PNR_UTILIZATION_yf_brd_win_soft   = 12
PNR_UTILIZATION_yf_brd_win_banks  = 30
PNR_UTILIZATION_yf_stc_win_banks  = 30
PNR_UTILIZATION_yf_stc_win_final  = 45
PNR_UTILIZATION_yf_rxfrm          = 40

# A die four times as high as it is wide has a quarter more edge than a
# square of the same area. The clock pin of such a die is held halfway up
# its left edge, because the tree grows from that pin and a pin near a
# corner would reach the far end of the die through the whole length.
PNR_ASPECT_RATIO_yf_brd_win_soft  = 4
PNR_ASPECT_RATIO_yf_brd_win_banks = 4

# On a die sized by its pins the cells are spread, not packed around the
# middle, so that the wires from the pins enter the logic gradually.
PNR_PLACE_DENSITY_yf_brd_win_soft = 0.35

# A unit that needs many hold cells after the clock tree is placed more
# loosely, so that the repair finds rows with room beside its registers.
PNR_PLACE_DENSITY_yf_stc_win_final = 0.50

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

# The staircase final and decode parts take some 8,000 and 16,000 inputs into
# registers through little or no logic. Behind a tree like that of the final
# part (222 to 266 ps at BC) each of these ends wants its own chain of hold
# cells. The platform keeps every cell of fractional drive out of the repair,
# the hold buffers HB1xp67 to HB4xp67 among them, which leaves BUFx2 at under
# half their delay per area. The units of this table get the platform's list
# without the hold buffers. It is an override, because the platform sets its
# own list after this file is read.
PNR_HOLD_BUFFERS_yf_stc_win_final  = 1
PNR_HOLD_BUFFERS_yf_stc_win_decode = 1

ifeq ($(PNR_HOLD_BUFFERS_$(DESIGN_NAME)),1)
  override export DONT_USE_CELLS = \
    *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
    N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
  export PRE_CTS_TCL = $(PNR_SETTINGS)hold_buffers.tcl
endif

# =============================================================================
# Pins
# =============================================================================
# The framer parts have some 10,000 pins on a core sized by their cells, so
# pins use two layers in each direction at one track apart.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
