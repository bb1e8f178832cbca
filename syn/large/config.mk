# Large build assembly, hardened block by block

BLH_TOP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BLH_BUILD = large
include $(BLH_TOP_DIR)/../flow.mk

export DESIGN_NAME = blh_lbist
export DESIGN_NICKNAME = blh_lbist_large
export SDC_FILE = $(BLH_TOP_DIR)/constraints.sdc

# The assembly itself is not routed, because it does not fit the machine
export BLOCKS = blh_slice blh_access blh_scheduler blh_diag blh_fabric

# Floorplan. Leave 2 um around the core for the M5 and M6 power ring,
# which the default 1 um does not hold.
export CORE_UTILIZATION = 40
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
