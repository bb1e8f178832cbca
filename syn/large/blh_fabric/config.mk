# Slice fabric block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../flow.mk

export DESIGN_NAME = blh_fabric
export DESIGN_NICKNAME = blh_lbist_large_blh_fabric
export SDC_FILE = $(BLH_BLOCK_DIR)/constraints.sdc

# Keep the block's power pins and wires on M5 and below, so the parent
# grid reaches it from M6 and the parent routes over it on M6 and M7
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5

# Floorplan
# Size the die for the pins rather than the cells. The fabric has 8,356
# pins, which need a perimeter of about 800 um at the default pin spacing.
export DIE_AREA = 0 0 220 220
export CORE_AREA = 1 1 219 219
export PLACE_DENSITY = 0.60
