# Slice-level testbench, run on both builds
#
# make test-slice                      every test on both builds
# make test-slice SLICE_TEST=overhead  one test (or a list) on both builds
# make test-slice SLICE_BUILDS=small   one build
# make test-slice FABRIC_STAGES=3      another reach-stage count, in its own folder
#
# A failed RTL assertion does not stop the simulation, so every check of the
# test still runs, but it fails the test. To debug, run the simulator with
# +TEST=<name> and +TRACE_FROM=<cycle> +TRACE_TO=<cycle> (port trace),
# +SHIFT_DUMP (every shift and record), +ATE_TRACE or +ATE_IN_PERCENT=<n>.

include dv/coverage/coverage.mk

# Run recipes in bash, which the known-failing match needs when this file is used alone
SHELL := /bin/bash

SLICE_TESTS := bist_runs divider_ratios capture_pulses masks_weights_hold dr01_defect \
	overhead abort_states warm_reset_states timeouts ate_run x_source hold_boundary \
	depth_bist depth_overhead depth_abort depth_warm_reset depth_por abort_windows hold_at_start \
	ate_short_chains tp_en_entry recovery_status rerun_limit rerun_limit_full ate_mask_ahead abort_start_faulted \
	recovery_aborts reset_end_sweep rerun_limit_exit log_stall_ratio
SLICE_TEST ?= $(SLICE_TESTS)
# Run in the small build only. rerun_limit_full waits out the largest rerun
# limit, 16.8 million cycles, which takes about 20 minutes with coverage in the
# large build, and the limit's timer has the same width in both builds.
SLICE_SMALL_ONLY := rerun_limit_full
SLICE_BUILDS ?= small large
SLICE_SEED ?= 1
# Reach stages each way, empty for each build's own count
FABRIC_STAGES ?=
SLICE_OUT ?= build/slice$(if $(FABRIC_STAGES),-stages$(FABRIC_STAGES))
SLICE_JOBS ?= 2
# The slice runs are long enough to pay for -O1
SLICE_OPT ?= -O1
SLICE_TIMEOUT ?= 3000
# Failed RTL assertions a run reports before it stops. Any one fails the test,
# so the mutant runs stop at the first.
SLICE_ERROR_LIMIT ?= 1000

# Add the slice sources when the build's file list does not name them yet
slice_rtl = -f rtl/blh_lbist_$(1).f \
	$(if $(shell grep -s blh_slice.sv rtl/blh_lbist_$(1).f),,rtl/slice/blh_seq_pkg.sv \
	$(filter-out rtl/slice/blh_seq_pkg.sv,$(wildcard rtl/slice/*.sv)))

.PHONY: test-slice $(addprefix slice-sim-,$(SLICE_BUILDS))

$(addprefix slice-sim-,$(SLICE_BUILDS)): slice-sim-%:
	@echo "=== slice testbench: build $*$(if $(FABRIC_STAGES), with $(FABRIC_STAGES) reach stages)"
	@mkdir -p $(SLICE_OUT)/$*
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ps/1ps --x-assign unique --x-initial unique -j $(SLICE_JOBS) $(COVERAGE_FLAGS) $(SIM_FLAGS) \
	  $(if $(FABRIC_STAGES),-DBLH_FABRIC_STAGES=$(FABRIC_STAGES)) \
	  $(call sim_make_flags_at,$(SLICE_OPT)) \
	  $(call slice_rtl,$*) -f rtl/blh_chk.f -f dv/slice/blh_slice_tb.f $(COVERAGE_SOURCES) \
	  --top-module blh_slice_tb --Mdir $(SLICE_OUT)/$*/obj -o sim \
	  > $(SLICE_OUT)/$*/build.log 2>&1 \
	  || { tail -n 30 $(SLICE_OUT)/$*/build.log; exit 1; }

# Runs that fail today, as <test>:<build>, each listed in the README's known issues
SLICE_KNOWN_FAILING ?=

# Runs at once in test-slice, one simulator process each
SLICE_PARALLEL ?= 4

SLICE_RUNS := $(foreach build,$(SLICE_BUILDS),$(foreach test,$(SLICE_TEST),\
	$(if $(and $(filter large,$(build)),$(filter $(test),$(SLICE_SMALL_ONLY))),,slice-$(test)-$(build))))

.PHONY: $(SLICE_RUNS)

# Run one test; the verdict goes to <test>.result
slice-%: SLICE_NAME = $(word 1,$(subst -, ,$*))
slice-%: SLICE_BUILD = $(word 2,$(subst -, ,$*))
$(SLICE_RUNS): slice-%:
	@log=$(SLICE_OUT)/$(SLICE_BUILD)/$(SLICE_NAME).log; \
	mkdir -p $(SLICE_OUT)/$(SLICE_BUILD)/coverage; rm -f $(SLICE_OUT)/$(SLICE_BUILD)/coverage/$(SLICE_NAME).dat; \
	echo "=== slice $(SLICE_NAME) ($(SLICE_BUILD) build, seed $(SLICE_SEED))"; \
	timeout $(SLICE_TIMEOUT) $(SLICE_OUT)/$(SLICE_BUILD)/obj/sim +TEST=$(SLICE_NAME) \
	  +verilator+seed+$(SLICE_SEED) +verilator+rand+reset+2 \
	  +verilator+error+limit+$(SLICE_ERROR_LIMIT) $(call coverage_file,$(SLICE_OUT)/$(SLICE_BUILD)/coverage/$(SLICE_NAME).dat) \
	  > $$log 2>&1; \
	status=$$?; \
	grep -E 'TIMEOUT|ERROR|%Error' $$log | head -n 8; grep -E '^(PASS|FAIL|OVERHEAD|ABORT)' $$log; \
	if [ $$status -eq 0 ] && grep -q '^PASS' $$log && ! grep -q '%Error' $$log; then \
	  echo PASS > $(SLICE_OUT)/$(SLICE_BUILD)/$(SLICE_NAME).result; \
	else \
	  echo FAIL > $(SLICE_OUT)/$(SLICE_BUILD)/$(SLICE_NAME).result; \
	fi

# Build both builds, run every test and sum the verdicts
test-slice: $(addprefix slice-sim-,$(SLICE_BUILDS))
	@rm -f $(foreach build,$(SLICE_BUILDS),$(SLICE_OUT)/$(build)/*.result)
	@$(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) -j $(SLICE_PARALLEL) \
	  --output-sync=target $(SLICE_RUNS) || true
	@passed=0; failed=0; known=0; failures=""; \
	for build in $(SLICE_BUILDS); do \
	  for test in $(SLICE_TEST); do \
	    if [[ $$build == large && " $(SLICE_SMALL_ONLY) " == *" $$test "* ]]; then \
	      echo "=== slice $$test ($$build build): small build only"; continue; \
	    fi; \
	    if grep -qs PASS $(SLICE_OUT)/$$build/$$test.result; then \
	      passed=$$((passed + 1)); \
	    elif [[ " $(SLICE_KNOWN_FAILING) " == *" $$test:$$build "* ]]; then \
	      known=$$((known + 1)); echo "$$test ($$build build): fails, a listed known issue"; \
	    else \
	      failed=$$((failed + 1)); failures="$$failures $$test:$$build"; \
	    fi; \
	  done; \
	done; \
	if [ -n "$$failures" ]; then echo "Failed:$$failures"; fi; \
	echo "slice tests: $$known known failing"; \
	echo "slice tests: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
