# Access block, large build

BLH_BLOCK_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_BLOCK_DIR)/../../block_flow.mk

# Block grid with the RAM macros' power pins connected
export PDN_TCL = $(BLH_BLOCK_DIR)/pdn.tcl

# Floorplan. A column of a table RAM and a window RAM bank stands at each
# side (macros.tcl), with the pins of every macro turned to the standard
# cells. The first layout, with the macros placed by the flow, failed global
# routing where a window bank's pins faced the back of a table RAM 4 um away.
export DIE_AREA = 0 0 180 180
export CORE_AREA = 1 1 179 179
export MACRO_PLACEMENT_TCL = $(BLH_BLOCK_DIR)/macros.tcl
export MACRO_PLACE_HALO = 4 4
export PLACE_DENSITY = 0.60

# Keep the block pins off the die edges behind the macro columns and below
# them, which only M5 crosses
export PLACE_PINS_ARGS = -exclude left:0-140 -exclude right:0-140 \
  -exclude bottom:0-45 -exclude bottom:135-180
