# Diagnosis block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../block_flow.mk

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
