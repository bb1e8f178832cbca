# Small build top with its four slice macros

BLH_TOP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = small
include $(BLH_TOP_DIR)/../flow.mk

export DESIGN_NAME = blh_lbist
export DESIGN_NICKNAME = blh_lbist_small
export SDC_FILE = $(BLH_TOP_DIR)/constraints.sdc

# Slice hardened once and placed at every slice position
export BLOCKS = blh_slice

# Floorplan. Leave 2 um around the core for the M5 and M6 power ring,
# which the default 1 um does not hold.
export CORE_UTILIZATION = 40
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
