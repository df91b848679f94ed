# =============================================================================
# config.mk : layout of one unit on ASAP7 with the SRAM macros
# =============================================================================
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT must name the module to lay out)
endif
ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST must name the synthesized netlist of $(PNR_UNIT))
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(abspath $(PNR_DIR)/../constraints.sdc)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
# Every macro that the RAM wrappers can choose is listed, so one setting
# serves every unit. The macros have a single Liberty view, used at both
# corners.
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeram7_256x256 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40

# The rasterizer and the Base blend unit take wide input buses straight into
# registers, whose hold padding at the fast corner left global routing
# overflowed at 40%, so they get more room. They were laid out so before the
# port budgets counted the clock latency, and have not been laid out at 40%
# since. The Wide blend unit signed off at 40% with the new budgets.
PNR_SPARSE_UNITS = tpz_raster
ifeq ($(PNR_UNIT),tpz_blend)
  ifeq ($(filter tpz_wide.f,$(notdir $(PNR_FILELIST))),)
    export CORE_UTILIZATION = 25
  endif
endif
ifneq ($(filter $(PNR_UNIT),$(PNR_SPARSE_UNITS)),)
  export CORE_UTILIZATION = 25
endif

# The tile buffer is 128 register files, each with all of its pins on one
# 28 um edge, and every slice takes the write buses of three clients and
# returns its read data to three shared selects. At 40% the macro placer
# counted some 20,000 wires more than the passages between macros hold, and
# global routing ended with 18% of the die above capacity, so this unit gets
# half the density
PNR_MACRO_UNITS = tpz_tile_buffer
ifneq ($(filter $(PNR_UNIT),$(PNR_MACRO_UNITS)),)
  export CORE_UTILIZATION = 20
endif

# The build is told by its file list, because a few units differ in size
# between the builds
PNR_WIDE := $(filter tpz_wide.f,$(notdir $(PNR_FILELIST)))

# In the Wide build the triangle setup unit left 1,396 hold fixes with no room
# in its packed rows at 40%, and hold stayed 347 ps short after the repair at
# global routing, so it gets the density of the render units. Its Base build
# signed off at 40%.
PNR_WIDE_SPARSE_UNITS = tpz_setup
ifneq ($(PNR_WIDE),)
  ifneq ($(filter $(PNR_UNIT),$(PNR_WIDE_SPARSE_UNITS)),)
    export CORE_UTILIZATION = 25
  endif
endif
export PLACE_DENSITY    ?= 0.60

# The depth unit has some 4,200 ports. Left free, the pins of its wide beat
# buses went to one edge, where global routing counted 3,555 nets for 3,139
# tracks, so each port group is given an edge of its own.
ifeq ($(PNR_UNIT),tpz_depth)
  export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/tpz_depth_pins.tcl
endif

# Hold is repaired to a small margin in the rasterizer, because the Wide
# build ended detailed routing 0.4 ps short of hold at the fast corner on a
# data pin of a setup-queue register file after repair to zero margin
PNR_HOLD_MARGIN_UNITS = tpz_raster
ifneq ($(filter $(PNR_UNIT),$(PNR_HOLD_MARGIN_UNITS)),)
  export HOLD_SLACK_MARGIN = 5
endif

# Setup is repaired to a margin in the Wide list writer, which missed by
# 22.6 ps after detailed routing at the write queue's head register, with the
# port budgets before they counted the clock latency. The sign-off check is
# unchanged.
PNR_SETUP_MARGIN_UNITS = tpz_list_writer
ifneq ($(filter $(PNR_UNIT),$(PNR_SETUP_MARGIN_UNITS)),)
  ifneq ($(findstring tpz_wide,$(PNR_FILELIST)),)
    export SETUP_SLACK_MARGIN = 40
  endif
endif

# Some units have more ports than a die of their cell area has pin slots on
# two layers, so pins take every track of four layers
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# In the Wide build the load/store unit ended detailed routing with one short
# on M6 between two output pins at the die edge, where pins may take
# neighbouring tracks, so there its pins keep one free track between them.
# At that spacing its die still has 20,744 pin slots for 4,042 ports, and
# detailed routing ended with no violation.
PNR_WIDE_PIN_SPACED_UNITS = tpz_ldst
ifneq ($(PNR_WIDE),)
  ifneq ($(filter $(PNR_UNIT),$(PNR_WIDE_PIN_SPACED_UNITS)),)
    export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
  endif
endif

# The Wide depth unit left two shorts between neighbouring pins of its left
# edge (issue_o and quad_i) after detailed routing, so its pins are spaced
# the same way in that build
ifeq ($(PNR_UNIT),tpz_depth)
  ifneq ($(PNR_WIDE),)
    export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
  endif
endif

# -----------------------------------------------------------------------------
# Timing hooks
# -----------------------------------------------------------------------------
export PRE_CTS_TCL           = $(PNR_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
