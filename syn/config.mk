# Whole-design synthesis on ASAP7

export BLH_BUILD ?= small
include $(dir $(lastword $(MAKEFILE_LIST)))flow.mk

export DESIGN_NAME = blh_lbist
export DESIGN_NICKNAME = blh_lbist_$(BLH_BUILD)
export SDC_FILE = $(BLH_SYN_DIR)/constraints.sdc

# Keep the unit hierarchy, which times better than a flat netlist here
export SYNTH_HIERARCHICAL = 1

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
