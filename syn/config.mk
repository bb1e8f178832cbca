# OpenROAD flow configuration for ASAP7

export BLH_BUILD ?= small
BLH_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BLH_ROOT := $(abspath $(BLH_SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = blh_lbist
export DESIGN_NICKNAME = blh_lbist_$(BLH_BUILD)

# Read the sources in file-list order
export VERILOG_FILES = $(addprefix $(BLH_ROOT)/,$(shell grep -v -E '^[[:space:]]*(//|\#|$$)' $(BLH_ROOT)/rtl/blh_lbist_$(BLH_BUILD).f))
export SDC_FILE = $(BLH_SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Keep the unit hierarchy, which times better than a flat netlist here
export SYNTH_HIERARCHICAL = 1

# Slow corner for synthesis, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Table RAM macro of each build
BLH_RAM_large = fakeram7_256x256
BLH_RAM_small = fakeram7_64x256
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(BLH_RAM_$(BLH_BUILD)).lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/$(BLH_RAM_$(BLH_BUILD)).lib
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
