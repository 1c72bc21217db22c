# ============================================================================
# config.mk : layout settings of one unit, ASAP7
# ============================================================================

LAYOUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# UNIT names the top of the run, and SYNTH_NETLIST_FILES its netlist.
export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(LAYOUT_DIR)/rdq_unit.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Each corner is timed in a timing mode of its own, which the hook
# pnr_modes.tcl makes at the start of every stage. CORNERS stays empty
# because its corners would share one mode and cannot be taken back, so
# the flow reads the libraries of CORNER alone and the hook adds the rest.
export CORNER          = WC
export CORNERS         =
export TIMING_CORNERS  = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# The issue and commit parts of rdq_iss have more port bits than the edge
# of a die of their area has every second track for, so their pins may
# take every track.
ifneq ($(filter rdq_iss_is rdq_iss_cm,$(UNIT)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The multiples and the residue check of rdq_dmul have more port bits than
# even every track of a die of their area can take, so their die is made
# larger as well.
ifneq ($(filter rdq_dmul_mult rdq_dmul_res,$(UNIT)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = 20
endif

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired with 10 ps to spare, because the extracted wires of the
# final report differ from the estimates that repair works with.
export HOLD_SLACK_MARGIN  = 10

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
# Every stage that times the design starts with the modes of the corners.
# The reset hook makes them too, where it runs before the stage's timing.
export PRE_FLOORPLAN_TCL                 = $(LAYOUT_DIR)/pnr_modes.tcl
export PRE_GLOBAL_PLACE_TCL              = $(LAYOUT_DIR)/pnr_modes.tcl
export PRE_RESIZE_TCL                    = $(LAYOUT_DIR)/pnr_modes.tcl
export POST_RESIZE_TCL                   = $(LAYOUT_DIR)/pnr_reset.tcl
export PRE_DETAIL_PLACE_TCL              = $(LAYOUT_DIR)/pnr_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL  = $(LAYOUT_DIR)/pnr_reset.tcl
export PRE_CTS_TCL                       = $(LAYOUT_DIR)/pnr_reset.tcl
export PRE_GLOBAL_ROUTE_TCL              = $(LAYOUT_DIR)/pnr_modes.tcl
export PRE_DETAIL_ROUTE_TCL              = $(LAYOUT_DIR)/pnr_modes.tcl
export PRE_FILLCELL_TCL                  = $(LAYOUT_DIR)/pnr_modes.tcl
export PRE_FINAL_REPORT_TCL              = $(LAYOUT_DIR)/pnr_modes.tcl
export POST_FINAL_REPORT_TCL             = $(LAYOUT_DIR)/pnr_summary.tcl
