# Hardened block flow settings

# The block's config.mk sets BLH_BLOCK_DIR and BLH_BUILD before it includes
# this file, and names the block by its folder
include $(dir $(lastword $(MAKEFILE_LIST)))flow.mk

export DESIGN_NAME := $(notdir $(BLH_BLOCK_DIR))
export DESIGN_NICKNAME := blh_lbist_$(BLH_BUILD)_$(DESIGN_NAME)
export SDC_FILE = $(BLH_BLOCK_DIR)/constraints.sdc

# Keep the block's power pins and wires on M5 and below, so the parent
# grid reaches it from M6 and the parent routes over it on M6 and M7
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
