# Slice fabric block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../block_flow.mk

# Size the die for the pins rather than the cells. The fabric has 8,356
# pins, which need a perimeter of about 800 um at the default pin spacing.
export DIE_AREA = 0 0 220 220
export CORE_AREA = 1 1 219 219
export PLACE_DENSITY = 0.60

# Place without the routability mode. With it, global placement kept
# inflating the cells at the pin edges and never brought the overflow below
# 0.45 in 5,700 iterations.
export GPL_ROUTABILITY_DRIVEN = 0

# Give global routing back some of the platform's layer reduction, which the
# floorplan sets at 25%. At that value global routing was left with a few
# dozen overflowing edges at the pin rows, with 17% of the routing resources
# used over the whole block.
export PRE_GLOBAL_ROUTE_TCL = $(BLH_BLOCK_DIR)/global_route.tcl
