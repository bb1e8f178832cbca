# Small build top with its four slice macros

BLH_TOP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = small
include $(BLH_TOP_DIR)/../flow.mk

export DESIGN_NAME = blh_lbist
export DESIGN_NICKNAME = blh_lbist_small
export SDC_FILE = $(BLH_TOP_DIR)/constraints.sdc

# Slice hardened once and placed at every slice position
export BLOCKS = blh_slice

# Top grid with the table RAMs' power pins connected
export PDN_TCL = $(BLH_TOP_DIR)/pdn.tcl

# Floorplan. The core holds two rows of two slices with a 70 um band for the
# central units between the rows, a 30 um channel between the columns and
# 10 um to the core edge. Leave 2 um around the core for the M5 and M6 power
# ring.
export DIE_AREA = 0 0 238 280
export CORE_AREA = 2 2 236 278
export MACRO_PLACEMENT_TCL = $(BLH_TOP_DIR)/macros.tcl
export PLACE_DENSITY = 0.60
