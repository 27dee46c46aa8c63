# ==============================================================================
# config.mk : OpenROAD flow settings for slr_top on ASAP7
# ==============================================================================

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME      = slr_top
export DESIGN_NICKNAME  = slr_top_$(SLR_BUILD)

SLR_ROOT               := $(abspath $(dir $(DESIGN_CONFIG))..)
SLR_BUILD              ?= large
SLR_FILE_LIST          := $(SLR_ROOT)/rtl/slr_$(SLR_BUILD).f

export VERILOG_FILES    = $(addprefix $(SLR_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's@//.*@@' $(SLR_FILE_LIST))))
export SDC_FILE         = $(SLR_ROOT)/syn/slr_top.sdc

# ------------------------------------------------------------------------------
# Corners
# ------------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Macros
# ------------------------------------------------------------------------------
# Tables use fakeram_256x64. The accumulator uses fakeram7_256x256 in the large
# build and fakeram7_128x64 in the small build.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ------------------------------------------------------------------------------
# Floorplan
# ------------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
