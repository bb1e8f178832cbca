# Shared OpenROAD flow settings

BLH_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BLH_ROOT := $(abspath $(BLH_SYN_DIR)/..)
export BLH_SYN_DIR

export PLATFORM = asap7

# Read the build's sources in file-list order
BLH_FILE_LIST = $(BLH_ROOT)/rtl/blh_lbist_$(BLH_BUILD).f
export VERILOG_FILES = $(addprefix $(BLH_ROOT)/,$(shell grep -v -E '^[[:space:]]*(//|\#|$$)' $(BLH_FILE_LIST)))

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM macros of each build, the table RAMs and in the large build the two
# banks of the window RAM. The small build keeps its window RAM in flops.
BLH_RAM_large = fakeram7_256x256 fakeram7_256x32
BLH_RAM_small = fakeram7_64x256
BLH_RAM_LIBS = $(foreach ram,$(BLH_RAM_$(BLH_BUILD)),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export ADDITIONAL_LEFS = $(foreach ram,$(BLH_RAM_$(BLH_BUILD)),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(BLH_RAM_LIBS)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# Close at the slow corner and time both. A hardened block's abstract comes
# in a slow and a fast view, and each corner must read its own view, never
# the typical one that the flow adds to ADDITIONAL_LIBS.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(BLH_RAM_LIBS) $(ADDITIONAL_SLOW_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BLH_RAM_LIBS) $(ADDITIONAL_FAST_LIBS)

# Repair hold with a margin for the extracted parasitics after routing, which
# took 8 to 11 ps off the fast-corner hold slack that the repair after global
# routing had left in the slices. The margin is a repair target on top of
# the port budget in ports.tcl, which closes every join at zero slack.
export HOLD_SLACK_MARGIN = 20

# Skip the flow's metrics report after each stage, which times the whole
# block again and takes minutes. The summary below replaces it.
export SKIP_REPORT_METRICS = 1

# Summarize each block per corner and clock after the final report
export POST_FINAL_REPORT_TCL = $(BLH_SYN_DIR)/final_report.tcl
