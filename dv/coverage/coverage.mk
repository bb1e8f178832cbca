# Code coverage flags

# Every simulation of make test is built with coverage and writes its own
# coverage.dat, which make coverage merges. The mutant runs set COVERAGE=0.
# Every .mk includes this file, so a run of one .mk alone builds the same way.
COVERAGE ?= 1
coverage_on = $(filter 1,$(COVERAGE))

# A run that ends on $stop, $fatal or the error limit still writes its data,
# through the vl_fatal of blh_cov_fatal.cpp
coverage_common = --coverage-line --coverage-user --coverage-max-width 4096 \
	dv/coverage/blh_coverage.vlt -CFLAGS -DVL_USER_FATAL dv/coverage/blh_cov_fatal.cpp

# The top-level builds leave out expression coverage, which more than doubled
# their simulation time. The unit and slice builds record it for every unit.
COVERAGE_FLAGS = $(if $(coverage_on),$(coverage_common) --coverage-expr)
COVERAGE_TOP_FLAGS = $(if $(coverage_on),$(coverage_common))
COVERAGE_SOURCES = $(if $(coverage_on),dv/coverage/blh_cov_pkg.sv dv/coverage/blh_fsm_cov.sv \
	dv/coverage/blh_slice_cov.sv dv/coverage/blh_cov_binds.sv)
COVERAGE_TOP_SOURCES = $(if $(coverage_on),dv/tb/blh_port_toggle_bits.sv \
	dv/tb/blh_port_toggle_mon.sv dv/coverage/blh_top_cov.sv)
# Further Verilator flags of every testbench build, which the mutant runs set
SIM_FLAGS ?=

# C++ optimization of the unit testbench builds, whose runs take seconds, so
# that the compiler's time decides. The slice and top-level builds set their own.
SIM_OPT ?= -O0
sim_make_flags_at = -MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=$(1)"
sim_make_flags = $(call sim_make_flags_at,$(SIM_OPT))

# Compile through ccache where it is installed. Files that two builds share
# (the Verilator runtime, and unchanged files of a rebuilt testbench) are
# then compiled once.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath build/ccache)
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

coverage_file = $(if $(coverage_on),+verilator+coverage+file+$(1))
