# Slice fabric block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../block_flow.mk

# Size the die for the pins, as a strip. The fabric has 8,356 pins, which
# take about 800 um of edge at the flow's pin spacing. Detailed routing holds
# every worker of a batch in memory until the batch ends, so its peak grows
# with the die area. A 220 um square went past 24 GB in the first pass, so
# the strip gives the same edge on less than half the area.
export DIE_AREA = 0 0 390 60
export CORE_AREA = 1 1 389 59
export PLACE_DENSITY = 0.60

# Place without the routability mode. With it, global placement on the
# square die kept inflating the cells at the pin edges and never brought the
# overflow below 0.45 in 5,700 iterations.
export GPL_ROUTABILITY_DRIVEN = 0

# Give global routing back some of the platform's layer reduction, which the
# floorplan sets at 25%. At that value global routing on the square die was
# left with a few dozen overflowing edges at the pin rows.
export PRE_GLOBAL_ROUTE_TCL = $(BLH_BLOCK_DIR)/global_route.tcl
