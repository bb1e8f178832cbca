# Sample partition and Python flow targets

SAMPLE_DIR := build/sample
SAMPLE_MODEL_DIR := dv/models/sample
SAMPLE_FLOW_DIR := dv/flows

# Sizes as c<chains>_l<chain length>: the small and large build defaults
SAMPLE_SIZES ?= c64_l8 c256_l2

# Signature dumps for galois-check, for example from the top-level test
SIG_DUMPS ?=

SAMPLE_CORE_SOURCES := $(addprefix $(SAMPLE_MODEL_DIR)/, \
	blh_tb_sample_pkg.sv \
	blh_tb_scan_cell.sv \
	blh_tb_sample_booth.sv \
	blh_tb_sample_square.sv \
	blh_tb_sample_sat32.sv \
	blh_tb_sample_round.sv \
	blh_tb_sample_compare.sv \
	blh_tb_sample_core.sv)
SAMPLE_TB_SOURCES := $(SAMPLE_CORE_SOURCES) \
	$(SAMPLE_MODEL_DIR)/blh_tb_sample_mission.sv \
	$(SAMPLE_MODEL_DIR)/tb/blh_tb_sample_tb.sv

sample_chains = $(patsubst c%,%,$(word 1,$(subst _, ,$(1))))
sample_length = $(patsubst l%,%,$(word 2,$(subst _, ,$(1))))

SAMPLE_NETLISTS := $(foreach size,$(SAMPLE_SIZES),$(SAMPLE_DIR)/sample_$(size).v)
SAMPLE_COVERAGE := $(addprefix sample-coverage-,$(SAMPLE_SIZES))
SAMPLE_TESTS := $(addprefix sample-test-,$(SAMPLE_SIZES))
SAMPLE_LINT := $(addprefix sample-lint-,$(SAMPLE_SIZES))

.PHONY: galois-check fault-coverage sample-test sample-lint sample-netlists \
	sample-captures \
	$(SAMPLE_COVERAGE) $(SAMPLE_TESTS) $(SAMPLE_LINT)

# Check the PRPG and MISR polynomials and any signature dumps
galois-check:
	@echo "=== galois-check"
	@mkdir -p $(SAMPLE_DIR)
	python3 $(SAMPLE_FLOW_DIR)/blh_galois_check.py --self-test $(SAMPLE_DIR) \
	  $(addprefix --dump ,$(SIG_DUMPS))

# Synthesize the sample core to a gate netlist for kyupy
sample-netlists: $(SAMPLE_NETLISTS)

$(SAMPLE_DIR)/sample_%.v: $(SAMPLE_CORE_SOURCES) $(SAMPLE_FLOW_DIR)/blh_sample_synth.tcl
	@echo "=== synthesize sample core $*"
	@mkdir -p $(SAMPLE_DIR)
	SAMPLE_NUM_CHAINS=$(call sample_chains,$*) SAMPLE_CHAIN_LEN=$(call sample_length,$*) \
	  SAMPLE_NETLIST=$(abspath $@) TMPDIR=/tmp \
	  yosys -q -l $(SAMPLE_DIR)/synth_$*.log -c $(SAMPLE_FLOW_DIR)/blh_sample_synth.tcl \
	  || { tail -n 25 $(SAMPLE_DIR)/synth_$*.log; exit 1; }
	@grep -E 'cells$$|DFF' $(SAMPLE_DIR)/sample_$*.stat

# Measure BIST fault coverage on each size
fault-coverage: $(SAMPLE_COVERAGE)

$(SAMPLE_COVERAGE): sample-coverage-%: $(SAMPLE_DIR)/sample_%.v
	@echo "=== coverage $*"
	python3 $(SAMPLE_FLOW_DIR)/blh_kyupy_flow.py coverage --netlist $< \
	  --chains $(call sample_chains,$*) --length $(call sample_length,$*) \
	  --out-dir $(SAMPLE_DIR) 2>&1 | tee $(SAMPLE_DIR)/coverage_$*.txt

# Standalone test: mission traffic, chain convention, and captures checked by kyupy
sample-test: $(SAMPLE_TESTS)

$(SAMPLE_DIR)/tb_%/Vblh_tb_sample_tb: $(SAMPLE_TB_SOURCES)
	@echo "=== build sample test $*"
	verilator --binary --timing -Wall -j 2 --build-jobs 2 $(sim_make_flags) -Mdir $(@D) \
	  --top-module blh_tb_sample_tb \
	  -GNUM_CHAINS=$(call sample_chains,$*) -GCHAIN_LEN=$(call sample_length,$*) \
	  $(SAMPLE_TB_SOURCES) > $(SAMPLE_DIR)/build_tb_$*.log 2>&1 \
	  || { tail -n 25 $(SAMPLE_DIR)/build_tb_$*.log; exit 1; }

$(SAMPLE_TESTS): sample-test-%: $(SAMPLE_DIR)/tb_%/Vblh_tb_sample_tb $(SAMPLE_DIR)/sample_%.v
	@echo "=== sample test $*"
	@for pulses in 1 2; do \
	  $(SAMPLE_DIR)/tb_$*/Vblh_tb_sample_tb +pulses=$$pulses +patterns=300 \
	    +dump=$(SAMPLE_DIR)/captures_$*_p$$pulses.txt || exit 1; \
	  python3 $(SAMPLE_FLOW_DIR)/blh_kyupy_flow.py captures \
	    $(SAMPLE_DIR)/captures_$*_p$$pulses.txt --netlist $(SAMPLE_DIR)/sample_$*.v || exit 1; \
	done

# Check a capture dump from the top-level test: make sample-captures
# CAPTURE_DUMP=<file> SAMPLE_SIZE=c<chains>_l<length>
SAMPLE_SIZE ?= c64_l8

sample-captures: $(SAMPLE_DIR)/sample_$(SAMPLE_SIZE).v
	@if [[ -z "$(CAPTURE_DUMP)" ]]; then echo "sample-captures: CAPTURE_DUMP is not set"; exit 1; fi
	python3 $(SAMPLE_FLOW_DIR)/blh_kyupy_flow.py captures $(CAPTURE_DUMP) --netlist $<

# Lint the sample core at each size
sample-lint: $(SAMPLE_LINT)

$(SAMPLE_LINT): sample-lint-%:
	@echo "=== lint sample core $*"
	verilator --lint-only -Wall --top-module blh_tb_sample_core \
	  -GNUM_CHAINS=$(call sample_chains,$*) -GCHAIN_LEN=$(call sample_length,$*) \
	  $(SAMPLE_CORE_SOURCES)
	slang -Werror --top blh_tb_sample_core \
	  -G NUM_CHAINS=$(call sample_chains,$*) -G CHAIN_LEN=$(call sample_length,$*) \
	  $(SAMPLE_CORE_SOURCES)
	verilator --lint-only -Wall --timing --top-module blh_tb_sample_tb \
	  -GNUM_CHAINS=$(call sample_chains,$*) -GCHAIN_LEN=$(call sample_length,$*) \
	  $(SAMPLE_TB_SOURCES)
