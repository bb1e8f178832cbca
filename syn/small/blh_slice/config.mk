# Slice block, small build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = small
include $(BLH_BLOCK_DIR)/../../block_flow.mk

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Partition pins on the left and bottom edges, fabric pins on the top and right
export IO_CONSTRAINTS = $(BLH_BLOCK_DIR)/pins.tcl
