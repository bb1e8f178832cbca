# Diagnosis block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../flow.mk

export DESIGN_NAME = blh_diag
export DESIGN_NICKNAME = blh_lbist_large_blh_diag
export SDC_FILE = $(BLH_BLOCK_DIR)/constraints.sdc

# Power pins on M5 only, so the parent grid reaches the block from M6
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Floorplan
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
