# ==============================================================================
# spad_config.mk : OpenROAD flow settings for slr_spad_top on ASAP7
# ==============================================================================

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = slr_spad_top
export DESIGN_NICKNAME     = slr_spad_top_$(SLR_BUILD)

SLR_ROOT                  := $(abspath $(dir $(DESIGN_CONFIG))..)
SLR_BUILD                 ?= spad
SLR_FILE_LIST             := $(SLR_ROOT)/rtl/slr_$(SLR_BUILD).f

export VERILOG_FILES       = $(addprefix $(SLR_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's@//.*@@' $(SLR_FILE_LIST))))
export SDC_FILE            = $(SLR_ROOT)/syn/slr_spad_top.sdc

# The layout starts from the netlist of the project's own synthesis step.
export SYNTH_NETLIST_FILES = $(SLR_NETLIST)

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------
# Each beam's two banks are two fakeregfile_128x64 each, 64 macros in all.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Every signal pin of fakeregfile_128x64 (about 150 on M4) lies on its left
# edge. The macro placer keeps the halo width of 4 um clear on that side, to
# leave the router room to reach them.
export MACRO_PLACE_HALO    = 4 2
export GDS_ALLOW_EMPTY     = fake.*

# The placed macros are then set against the M5 tracks, so that the router
# can reach their pins without spacing faults at the ends of their straps.
export POST_MACRO_PLACE_TCL = $(SLR_ROOT)/syn/macro_pin_tracks.tcl

# ------------------------------------------------------------------------------
# Floorplan
# ------------------------------------------------------------------------------
export CORE_UTILIZATION   ?= 40

# ------------------------------------------------------------------------------
# Timing
# ------------------------------------------------------------------------------
# Recovery and removal checks are off until placement ends, as for slr_top.
SLR_DATA_ONLY_TIMING                = $(SLR_ROOT)/syn/data_only_timing.tcl
export PRE_FLOORPLAN_TCL            = $(SLR_DATA_ONLY_TIMING)
export PRE_MACRO_PLACE_TCL          = $(SLR_DATA_ONLY_TIMING)
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SLR_DATA_ONLY_TIMING)
export PRE_IO_PLACEMENT_TCL         = $(SLR_DATA_ONLY_TIMING)
export PRE_GLOBAL_PLACE_TCL         = $(SLR_DATA_ONLY_TIMING)

# The routed layout must keep 20 ps of hold slack at both corners (ps, the
# unit of the cell libraries). Hold is repaired to 40 ps before routing, to
# leave room for what the routed wires take from it.
export SLR_HOLD_SIGNOFF_MARGIN      = 20
export HOLD_SLACK_MARGIN            = 40

# Worst paths and slack of each corner for the sign-off check
export POST_FINAL_REPORT_TCL        = $(SLR_ROOT)/syn/signoff_report.tcl
