# Bloemhof-LBIST build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILDS := large small
TOP := blh_lbist
CHK_LIST := rtl/blh_chk.f
WAIVERS := rtl/lint_waivers.vlt
BUILD_DIR := build

# Reach stages each way for lint and elab, empty for each build's own count
FABRIC_STAGES ?=
STAGE_DEFINES := $(if $(FABRIC_STAGES),-DBLH_FABRIC_STAGES=$(FABRIC_STAGES))
ELAB_SUFFIX := $(if $(FABRIC_STAGES),-stages$(FABRIC_STAGES))

# Common-block testbenches, each as NAME or NAME:BUILD
COMMON_TESTS ?= \
	blh_fifo_tb \
	blh_fifo_tb:large \
	blh_rr_arb_tb \
	blh_ram_1p_tb \
	blh_ram_1p_tb:large \
	blh_reset_ctrl_tb \
	blh_reset_sync_tb \
	blh_pipe_tb

# Test targets run by make test
TEST_TARGETS ?= \
	test-common \
	galois-check \
	sample-test \
	fault-coverage \
	test-model \
	test-access \
	test-sched \
	test-diag \
	test-part-seq \
	test-fabric \
	test-slice-units \
	test-slice \
	test-top \
	test-top-stages

# Test targets that fail today, each listed in the README's known issues
KNOWN_FAILING ?=

SEED ?= 1

NUM_CORES ?= $(shell nproc)
# Mutant rows that survive or cannot be judged today, each listed in the README's known issues
KNOWN_SURVIVORS ?= M27,M84


# Mutant rows run at once, one a core, each building with two jobs
MUTANT_JOBS ?= $(NUM_CORES)
# Wall-clock limit of one row in seconds, which the script scales for proofs,
# top-level rows and unmutated runs. It is set for a machine whose every core
# is busy, because only a failing row ever waits for it.
MUTANT_TIMEOUT ?= 900
MUTANT_OUT ?= $(BUILD_DIR)/mutants


LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
ELAB := $(addprefix elab-,$(BUILDS))
SYNTH := $(addprefix synth-,$(BUILDS))

.PHONY: all lint test elab mutants synth clean $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB) $(SYNTH)

all: lint test elab

# Lint each build with Verilator and slang

lint: $(LINT_VERILATOR) $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "=== lint $* build: verilator"
	verilator --lint-only -Wall $(STAGE_DEFINES) $(WAIVERS) -f rtl/blh_lbist_$*.f -f $(CHK_LIST) --top-module $(TOP)

$(LINT_SLANG): lint-slang-%:
	@echo "=== lint $* build: slang"
	slang -Werror $(STAGE_DEFINES) -f rtl/blh_lbist_$*.f -f $(CHK_LIST) --top $(TOP)

# Run the self-checking tests
test:
	KNOWN_FAILING="$(KNOWN_FAILING)" scripts/run_targets.sh $(TEST_TARGETS)

.PHONY: test-common
test-common:
	SEED=$(SEED) COVERAGE_FLAGS="$(COVERAGE_FLAGS)" SIM_FLAGS="$(SIM_FLAGS)" SIM_OPT="$(SIM_OPT)" COVERAGE_SOURCES="$(COVERAGE_SOURCES)" \
	  scripts/run_tests.sh $(COMMON_TESTS)

# Elaborate each build in Yosys and reject latches, loops and bad drivers
elab: $(ELAB)

$(ELAB): elab-%:
	@echo "=== elab $* build$(if $(FABRIC_STAGES), with $(FABRIC_STAGES) reach stages)"
	@mkdir -p $(BUILD_DIR)/elab/$*$(ELAB_SUFFIX)
	BLH_BUILD=$* BLH_LIST=rtl/blh_lbist_$*.f BLH_TOP=$(TOP) BLH_OUT=$(BUILD_DIR)/elab/$*$(ELAB_SUFFIX) \
	  BLH_DEFINES="$(STAGE_DEFINES)" TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/$*$(ELAB_SUFFIX)/yosys.log \
	  -c scripts/elab.tcl || { tail -n 25 $(BUILD_DIR)/elab/$*$(ELAB_SUFFIX)/yosys.log; exit 1; }
	@echo "=== elab $* build: clean, report in $(BUILD_DIR)/elab/$*$(ELAB_SUFFIX)/stat.txt"

# Run every row of the mutant table against its test or proof
mutants:
	@start=$$(date +%s); \
	python3 scripts/mutants.py check && \
	COVERAGE=0 python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --known "$(KNOWN_SURVIVORS)" \
	  --timeout $(MUTANT_TIMEOUT) --work $(MUTANT_OUT); \
	status=$$?; \
	echo "=== mutants: wall time $$(( $$(date +%s) - start )) s with $(MUTANT_JOBS) jobs"; \
	exit $$status

# Run only the rows proved equivalent with eqy
MUTANT_PROOF_OUT ?= $(BUILD_DIR)/mutant-proofs

.PHONY: mutant-proofs
mutant-proofs:
	python3 scripts/mutants.py run --proofs --jobs 2 --work $(MUTANT_PROOF_OUT)

# Synthesize each build with the OpenROAD flow, stopping after synthesis
synth: $(SYNTH)

$(SYNTH): synth-%:
	@if [[ -z "$(FLOW_HOME)" ]]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  BLH_BUILD=$* WORK_HOME=$(CURDIR)/$(BUILD_DIR)/syn NUM_CORES=$(NUM_CORES) synth

# Time each synthesized build at the slow and fast corners with OpenSTA
TIMING_BUILDS ?= $(BUILDS)
TIMING_OUT ?= $(BUILD_DIR)/timing
TIMING := $(addprefix timing-,$(TIMING_BUILDS))
FLOW_VARS = make -s --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD_DIR)/syn

.PHONY: timing $(TIMING)

timing: $(TIMING)
	python3 scripts/timing_report.py $(foreach build,$(TIMING_BUILDS),$(build):$(TIMING_OUT)/$(build))

$(TIMING): timing-%:
	@if [[ -z "$(FLOW_HOME)" ]]; then echo "timing: FLOW_HOME is not set"; exit 1; fi
	@netlist=$(BUILD_DIR)/syn/results/asap7/blh_lbist_$*/base/1_2_yosys.v; \
	if [[ ! -f $$netlist ]]; then echo "timing: $$netlist is missing, run make synth-$* first"; exit 1; fi; \
	mkdir -p $(TIMING_OUT)/$*; \
	for corner in WC BC; do \
	  libs=$$($(FLOW_VARS) BLH_BUILD=$* print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
	  if [[ -z "$$libs" ]]; then echo "timing: no $$corner libraries"; exit 1; fi; \
	  BLH_BUILD=$* BLH_CORNER=$$corner BLH_NETLIST=$$netlist BLH_LIBS="$$libs" \
	    BLH_SDC=syn/constraints.sdc BLH_SYN_DIR=$(CURDIR)/syn BLH_OUT=$(TIMING_OUT)/$* \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(TIMING_OUT)/$*.$$corner.log 2>&1 \
	    || { tail -n 20 $(TIMING_OUT)/$*.$$corner.log; exit 1; }; \
	  grep '^sta:' $(TIMING_OUT)/$*.$$corner.log; \
	done

# Merge the coverage data of make test and check it per RTL unit
COVERAGE_BUILDS ?= $(BUILDS)
COVERAGE_OUT ?= $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
# Units and cover points under target today, each listed in the README's known issues
COVERAGE_KNOWN_MISSES ?=

coverage_name = $(firstword $(subst :, ,$(1)))
coverage_build = $(or $(word 2,$(subst :, ,$(1))),small)
coverage_top_dats = $(foreach test,$(TOP_TESTS),$(TOP_OUT)/$(1)/$(test)/coverage.dat)
coverage_slice_dats = $(foreach test,$(if $(filter large,$(1)),$(filter-out $(SLICE_SMALL_ONLY),$(SLICE_TESTS)),$(SLICE_TESTS)),$(SLICE_OUT)/$(1)/coverage/$(test).dat)
coverage_dats = $(call coverage_top_dats,$(1)) $(call coverage_slice_dats,$(1)) \
	$(foreach test,$(SLICE_UNITS_TESTS),$(SLICE_UNITS_OUT)/$(1)/$(test)/coverage.dat) \
	$(ACCESS_OUT)/coverage_$(1).dat \
	$(DIAG_BUILD_DIR)/$(1)/coverage.dat \
	$(DIAG_BUILD_DIR)/record-$(1)/coverage.dat \
	$(FABRIC_OUT)/$(1)/coverage.dat \
	$(PART_SEQ_OUT)/$(1)/coverage.dat \
	$(foreach seed,$(SCHED_SEEDS),$(SCHED_BUILD_DIR)/$(1)/seed$(seed)/coverage.dat) \
	$(foreach spec,$(COMMON_TESTS),$(if $(filter $(1),$(call coverage_build,$(spec))),\
	  build/tests/$(1)/$(call coverage_name,$(spec))/coverage.dat))

.PHONY: coverage
coverage:
	@echo "=== coverage: merge the data of make test, $(COVERAGE_BUILDS) build"
	@rm -rf $(COVERAGE_OUT); mkdir -p $(COVERAGE_OUT)
	@$(foreach build,$(COVERAGE_BUILDS),printf '%s\n' $(call coverage_dats,$(build)) \
	  > $(COVERAGE_OUT)/expected_$(build).txt; \
	  printf '%s\n' $(call coverage_top_dats,$(build)) > $(COVERAGE_OUT)/expected_$(build)_top.txt; \
	  printf '%s\n' $(call coverage_slice_dats,$(build)) > $(COVERAGE_OUT)/expected_$(build)_slice.txt;)
	@for list in $(COVERAGE_OUT)/expected_*.txt; do \
	  name=$${list##*/expected_}; name=$${name%.txt}; \
	  files=$$(while read -r file; do [[ -f $$file ]] && echo $$file; done < $$list); \
	  files=$$(python3 scripts/coverage_report.py --scrub $(COVERAGE_OUT)/scrubbed/$$name $$files) \
	    || exit 1; \
	  if [[ -n $$files ]]; then \
	    verilator_coverage --write $(COVERAGE_OUT)/$$name.dat $$files || exit 1; \
	  fi; \
	done
	@dats=$$(ls $(COVERAGE_OUT)/*.dat 2> /dev/null | grep -v -e _top.dat -e _slice.dat); \
	if [[ -n $$dats ]]; then \
	  verilator_coverage --write $(COVERAGE_OUT)/merged.dat $$dats && \
	  verilator_coverage --annotate $(COVERAGE_OUT)/annotated --annotate-min 1 \
	    $(COVERAGE_OUT)/merged.dat > $(COVERAGE_OUT)/annotate.log 2>&1; \
	fi
	python3 scripts/coverage_report.py --out $(COVERAGE_OUT) --builds "$(COVERAGE_BUILDS)" \
	  --exclusions $(COVERAGE_EXCLUSIONS) --known "$(COVERAGE_KNOWN_MISSES)"

clean:
	rm -rf $(BUILD_DIR) obj_dir

# Unit and top-level test fragments
include $(sort $(wildcard dv/*/*.mk dv/*/*/*.mk))
include syn/pnr.mk
