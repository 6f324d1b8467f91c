# ----------------------------------------------------------------------------
# config.mk : place-and-route settings for OpenROAD-flow-scripts
# ----------------------------------------------------------------------------

SYN_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

# ============================================================================
# Design
# ============================================================================

# The block is past the cell count of one layout, so each unit is laid out
# as its own top: make passes UNIT (hf_bank, hf_axi_port and so on).
ifeq ($(strip $(UNIT)),)
$(error UNIT names no unit)
endif

export DESIGN_NAME          = $(UNIT)
export DESIGN_NICKNAME      = $(UNIT)
export PLATFORM             = asap7

# $(call file_list,LIST): the sources of a .f list, with nested -f lists
file_list = $(foreach word,$(shell sed -e 's|//.*||' -e 's|^-f  *|@|' -e '/^[+-]/d' $(1)),$(if $(filter @%,$(word)),$(call file_list,$(PROJECT_DIR)/$(patsubst @%,%,$(word))),$(PROJECT_DIR)/$(word)))

export VERILOG_FILES       := $(call file_list,$(PROJECT_DIR)/rtl/hf_bisr.f)
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE             = $(SYN_DIR)/hf_bisr.sdc

# The reset tree exists from placement on, so its paths are timed there.
export RESET_PATHS_TIMED    = 1

# ============================================================================
# Macros
# ============================================================================

MACROS                     := $(shell sed -e 's/\#.*//' $(SYN_DIR)/macros.txt)

export ADDITIONAL_LEFS      = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO     = 2 2

# The fakeram macros have no GDS view.
export GDS_ALLOW_EMPTY      = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.60

# Timing repair runs on the wires of the global route, and the extracted
# wires of the detailed route came out up to 40 ps slower, so repair keeps
# 50 ps in hand.
export SETUP_SLACK_MARGIN   = 50

# The test scheduler and the scrub have more ports than the edge of a die
# at this utilization holds on every second track, so their pins take every
# track.
ifneq ($(filter $(UNIT),hf_tmarch hf_scrub),)
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
endif

# ============================================================================
# Reports
# ============================================================================

# Cells, area, routing and the slack of each corner, for the results table
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/unit_report.tcl
