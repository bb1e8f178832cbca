# Code coverage. With COVERAGE=1 every simulation build of make test takes
# these flags, and every run writes its coverage.dat into its own build
# folder. Every .mk includes this file, so a run of one .mk alone builds with
# the same flags. It is off by default because it triples the simulation time
# of the top-level tests, which the test command cannot afford today.
COVERAGE ?= 0
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-expr --coverage-user \
	 --coverage-max-width 4096 dv/coverage/blh_coverage.vlt)
COVERAGE_SOURCES = $(if $(filter 1,$(COVERAGE)),dv/coverage/blh_cov_pkg.sv dv/coverage/blh_fsm_cov.sv \
	dv/coverage/blh_slice_cov.sv dv/coverage/blh_cov_binds.sv)
COVERAGE_TOP_SOURCES = $(if $(filter 1,$(COVERAGE)),dv/tb/blh_port_toggle_bits.sv \
	dv/tb/blh_port_toggle_mon.sv dv/coverage/blh_top_cov.sv)
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1))
