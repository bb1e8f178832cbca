# Top-level tests, run on both builds

include dv/coverage/coverage.mk

# Run recipes in bash, which the verdict loop needs when this file is used alone
SHELL := /bin/bash

TOP_TESTS_BIST := bist_e2e bist_wrong_golden bist_x_source dr01_top overhead sample_kyupy
TOP_TESTS_CLOCK := cov_configs
TOP_TESTS_DEPTH := depth_bist depth_overhead depth_abort depth_warm_reset depth_por sample_kyupy_depth2
TOP_TESTS_ATE := ate_run ate_abort ate_groups ate_concurrent ate_random ate_owner_move \
	ate_queued_owner ate_queued_short ate_queued_groups
TOP_TESTS_DIAG := diag_rerun diag_log_full diag_multi dr09_boundaries diag_rerun_limit_exit \
	diag_stall_ratio
TOP_TESTS_RESULTS := result_codes fault_interval_bits fault_intervals run_end_cancels
TOP_TESTS_RANDOM := invariants_random random_traffic_s1 random_traffic_s2 random_traffic_s3 \
	random_traffic_s4 random_traffic_s8
TOP_TESTS_RESET := reset_por reset_warm reset_warm_faulted reset_trst reset_warm_short \
	reset_warm_snapshot reset_warm_sm_inputs reset_warm_sm_edges reset_warm_done reset_warm_report \
	dr16_recover_admit
TOP_TESTS_ABORT := abort_sweep abort_deadline abort_reset_hold abort_reset_expiry abort_exit_sweep \
	quiesce_timeouts
TOP_TESTS_SCHED := request_meets source_priorities budget_held dr16_budget_spacing
TOP_TESTS_TAP := tap_regs tap_trst_stop tap_openocd tap_pause tap_refused_status tap_por_stopped
TOP_TESTS_ACCESS := apb_tap_same_cycle access_window_same_cycle access_window_rmw_snapshot \
	access_window_midrun access_window_warm_reset access_window_reset_values access_window_lock_rmw
TOP_TESTS_RESET_ONCE := reset_end_once reset_end_once_faults reset_end_once_cancels reset_warm_pulses \
	reset_kept_end_abort
TOP_TESTS := $(TOP_TESTS_BIST) $(TOP_TESTS_CLOCK) $(TOP_TESTS_DEPTH) $(TOP_TESTS_ATE) \
	$(TOP_TESTS_DIAG) $(TOP_TESTS_RESULTS) $(TOP_TESTS_RANDOM) $(TOP_TESTS_RESET) \
	$(TOP_TESTS_ABORT) $(TOP_TESTS_SCHED) $(TOP_TESTS_TAP) $(TOP_TESTS_ACCESS) \
	$(TOP_TESTS_RESET_ONCE)
TOP_TEST ?= $(TOP_TESTS)

# A test named <test>_s<N> for a test listed here runs with seed N
TOP_SEEDED := random_traffic
top_base = $(or $(firstword $(foreach test,$(TOP_SEEDED),$(if $(filter $(test)_s%,$(1)),$(test)))),$(1))
top_seed = $(if $(filter-out $(1),$(call top_base,$(1))),$(patsubst $(call top_base,$(1))_s%,%,$(1)),$(TOP_SEED))
TOP_BUILDS ?= small large
TOP_SEED ?= 1

# Reach stages of a test build. A build named <size>_s<N> (small_s3) compiles
# with N stages, and setting FABRIC_STAGES gives every other build named in
# TOP_BUILDS that count, in a folder of its own. These builds record no
# coverage, because make coverage merges only the folders of the shipped builds.
FABRIC_STAGES ?=
top_builds = $(foreach build,$(TOP_BUILDS),$(if $(and $(FABRIC_STAGES),$(if $(findstring _s,$(build)),,1)),$(build)_s$(FABRIC_STAGES),$(build)))
top_build_size = $(firstword $(subst _, ,$(1)))
top_build_stages = $(patsubst s%,%,$(word 2,$(subst _, ,$(1))))
top_coverage = $(if $(call top_build_stages,$(1)),,$(coverage_on))
TOP_OUT ?= build/top
TOP_JOBS ?= 2
TOP_TIMEOUT ?= 1800
# Failed RTL assertions a run reports before it stops. Any one fails the test,
# so the mutant runs stop at the first.
TOP_ERROR_LIMIT ?= 1000
TOP_PYTHON ?= python3
# C++ optimization of the generated code and of Verilator's runtime library.
# -O2 for the generated code doubles the large build's processor time and
# saves only a few percent of a run. The runtime library compiles at -O1,
# because every assertion evaluation calls its assertion control, which took
# a sixth of a large-build run at -O0.
TOP_OPT_FAST ?= -O1
TOP_OPT_GLOBAL ?= -O1
TOP_SAMPLE_RUN := dv/tests/cases/blh_sample_run.txt

# Runs at once in test-top, one simulator process each
TOP_PARALLEL ?= 4

# Runs that fail today, as <test>:<build>, each listed in the README's known issues
TOP_KNOWN_FAILING ?=

# Chain count and length of the sample core in each build
top_chains = $(if $(filter large,$(call top_build_size,$(1))),256,64)
top_sample_length = $(if $(filter large,$(call top_build_size,$(1))),2,8)

# RTL sources and the sample core for partition 0
top_rtl = $(addprefix -DBLH_FABRIC_STAGES=,$(call top_build_stages,$(1))) \
	-f rtl/blh_lbist_$(call top_build_size,$(1)).f
top_sample = -GSAMPLE_CORE=1 $(filter-out %_pkg.sv,$(wildcard dv/models/sample/*.sv))
top_sample_pkg = dv/models/sample/blh_tb_sample_pkg.sv

# Tests that run longest, started first so that no core waits for them at the end
TOP_LONG ?= random_traffic_s1 random_traffic_s2 random_traffic_s3 random_traffic_s4 random_traffic_s8 \
	invariants_random diag_log_full abort_sweep reset_warm_done request_meets \
	dr16_budget_spacing abort_exit_sweep abort_reset_expiry dr16_recover_admit diag_multi \
	reset_kept_end_abort
top_ordered = $(foreach test,$(TOP_LONG),$(filter $(test),$(TOP_TEST))) $(filter-out $(TOP_LONG),$(TOP_TEST))

# Runs of the large build first, because each run there takes longer
TOP_RUNS := $(foreach test,$(top_ordered),$(foreach build,$(sort $(top_builds)),top-$(test)-$(build)))

.PHONY: test-top test-top-stages $(addprefix top-sim-,$(top_builds)) $(TOP_RUNS)

# Build the testbench once per build
$(addprefix top-sim-,$(top_builds)): top-sim-%:
	@echo "=== top testbench: build $*"
	@mkdir -p $(TOP_OUT)/$*
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ps/1ps --x-assign unique --x-initial unique -j $(TOP_JOBS) \
	  $(if $(call top_coverage,$*),$(COVERAGE_TOP_FLAGS)) $(SIM_FLAGS) \
	  -MAKEFLAGS "OPT_FAST=$(TOP_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=$(TOP_OPT_GLOBAL)" \
	  $(call top_rtl,$*) -f rtl/blh_chk.f $(call top_sample_pkg,$*) $(call top_sample,$*) \
	  -f dv/tb/blh_tb_top.f $(if $(call top_coverage,$*),$(COVERAGE_SOURCES) $(COVERAGE_TOP_SOURCES)) \
	  --top-module blh_tb_top --Mdir $(TOP_OUT)/$*/obj -o sim \
	  > $(TOP_OUT)/$*/build.log 2>&1 \
	  || { tail -n 30 $(TOP_OUT)/$*/build.log; exit 1; }

# Synthesize the sample core and let kyupy compute the captures of the run's loads
$(TOP_OUT)/%/sample_expected.cap: $(TOP_SAMPLE_RUN) dv/flows/blh_expected_captures.py
	@echo "=== sample core: netlist and expected captures, $* build"
	@mkdir -p $(TOP_OUT)/$*
	SAMPLE_NUM_CHAINS=$(call top_chains,$*) SAMPLE_CHAIN_LEN=$(call top_sample_length,$*) \
	  SAMPLE_NETLIST=$(TOP_OUT)/$*/sample.v TMPDIR=/tmp \
	  yosys -q -l $(TOP_OUT)/$*/sample_synth.log -c dv/flows/blh_sample_synth.tcl > /dev/null
	$(TOP_PYTHON) dv/flows/blh_expected_captures.py $(TOP_SAMPLE_RUN) \
	  --netlist $(TOP_OUT)/$*/sample.v --chains $(call top_chains,$*) \
	  --length $(call top_sample_length,$*) --out $@ > $(TOP_OUT)/$*/sample_expected.log 2>&1 \
	  || { tail -n 20 $(TOP_OUT)/$*/sample_expected.log; exit 1; }

# Run one test; the verdict goes to <test>.result and the summary
top-%: TOP_NAME = $(word 1,$(subst -, ,$*))
top-%: TOP_BUILD = $(word 2,$(subst -, ,$*))
$(TOP_RUNS): top-%:
	@log=$(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME).log; \
	result=$(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME).result; \
	mkdir -p $(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME); \
	echo "=== top $(TOP_NAME) ($(TOP_BUILD) build, seed $(call top_seed,$(TOP_NAME)))"; \
	status=0; \
	if [[ $(TOP_NAME) == sample_kyupy* ]]; then \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	    $(TOP_OUT)/$(TOP_BUILD)/sample_expected.cap > $$log.expected 2>&1 || status=1; \
	  cat $$log.expected; \
	fi; \
	rm -f $(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME)/coverage.dat $(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME)/port_toggles.txt; \
	if [[ $$status -eq 0 ]]; then \
	  timeout $(TOP_TIMEOUT) $(TOP_OUT)/$(TOP_BUILD)/obj/sim +TEST=$(TOP_NAME) \
	    +OUT=$(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME) \
	    +SAMPLE_EXPECTED=$(TOP_OUT)/$(TOP_BUILD)/sample_expected.cap \
	    $(if $(filter random_traffic%,$(TOP_NAME)),+PART0_GENERIC) \
	    +verilator+seed+$(call top_seed,$(TOP_NAME)) +verilator+rand+reset+2 +verilator+error+limit+$(TOP_ERROR_LIMIT) \
	    $(if $(call top_coverage,$(TOP_BUILD)),+verilator+coverage+file+$(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME)/coverage.dat) \
	    > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|OVERHEAD)|ERROR|%Error|openocd:' $$log | head -n 16; \
	  grep -q '^PASS' $$log || status=1; \
	  if grep -q '%Error' $$log; then echo "RTL assertion failures in $$log"; status=1; fi; \
	fi; \
	if [[ $$status -eq 0 && $(TOP_NAME) == sample_kyupy* ]]; then \
	  $(TOP_PYTHON) dv/flows/blh_kyupy_flow.py captures \
	    $(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME)/sample_observed.cap \
	    --netlist $(TOP_OUT)/$(TOP_BUILD)/sample.v > $$log.kyupy 2>&1 || status=1; \
	  tail -n 2 $$log.kyupy; \
	  $(TOP_PYTHON) dv/flows/blh_galois_check.py \
	    --dump $(TOP_OUT)/$(TOP_BUILD)/$(TOP_NAME)/sample_signatures.sig > $$log.galois 2>&1 \
	    || status=1; \
	  tail -n 2 $$log.galois; \
	fi; \
	if [[ $$status -eq 0 ]]; then echo PASS > $$result; else echo FAIL > $$result; fi; \
	echo "top $(TOP_NAME) ($(TOP_BUILD) build): $$(cat $$result)"

# Each run waits only for the build and the expected captures it needs
$(foreach build,$(top_builds),$(eval $(filter %-$(build),$(TOP_RUNS)): top-sim-$(build)))
$(foreach build,$(top_builds),$(eval $(filter top-sample_kyupy%-$(build),$(TOP_RUNS)): \
	$(TOP_OUT)/$(build)/sample_expected.cap))

# Build both builds, run every test as soon as its build is done and sum the verdicts
test-top:
	@rm -f $(foreach build,$(top_builds),$(TOP_OUT)/$(build)/*.result)
	@$(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) -j $(TOP_PARALLEL) \
	  --output-sync=target $(TOP_RUNS) || true; \
	passed=0; failed=0; known=0; failures=""; known_failures=""; \
	for build in $(top_builds); do \
	  for test in $(TOP_TEST); do \
	    if [[ -f $(TOP_OUT)/$$build/$$test.result ]] && grep -q PASS $(TOP_OUT)/$$build/$$test.result; then \
	      passed=$$((passed + 1)); \
	    elif [[ " $(TOP_KNOWN_FAILING) " == *" $$test:$$build "* ]]; then \
	      known=$$((known + 1)); known_failures="$$known_failures $$test:$$build"; \
	    else \
	      failed=$$((failed + 1)); failures="$$failures $$test:$$build"; \
	    fi; \
	  done; \
	done; \
	[[ -n "$$known_failures" ]] && echo "Failed, known issues:$$known_failures"; \
	[[ -n "$$failures" ]] && echo "Failed:$$failures"; \
	echo "top tests: $$known known failing"; \
	echo "top tests: $$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# Tests of the small build with three reach stages, one stage count above
# both shipped builds, which test-top-stages runs on their own build
TOP_STAGES_BUILD := small_s3
TOP_STAGES_TESTS := bist_e2e ate_run depth_warm_reset reset_end_once budget_held \
	dr16_recover_admit random_traffic_s1

test-top-stages:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-top FABRIC_STAGES= \
	  TOP_BUILDS=$(TOP_STAGES_BUILD) TOP_TEST="$(TOP_STAGES_TESTS)"
