# Slice block, small build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = small
include $(BLH_BLOCK_DIR)/../../flow.mk

export DESIGN_NAME = blh_slice
export DESIGN_NICKNAME = blh_lbist_small_blh_slice
export SDC_FILE = $(BLH_BLOCK_DIR)/constraints.sdc

# Keep the block's power pins and wires on M5 and below, so the parent
# grid reaches it from M6 and the parent routes over it on M6 and M7
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Partition pins on the left and bottom edges, fabric pins on the top and right
export IO_CONSTRAINTS = $(BLH_BLOCK_DIR)/pins.tcl
