# Layout with the OpenROAD flow

PNR_OUT ?= $(BUILD_DIR)/pnr
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  WORK_HOME=$(CURDIR)/$(PNR_OUT) NUM_CORES=$(NUM_CORES)
PNR_RESULTS = $(PNR_OUT)/results/asap7
LARGE_CENTRAL_UNITS := access scheduler diag fabric

.PHONY: pnr pnr-check-flow pnr-small pnr-slice-small pnr-slice-large pnr-report synth-top-small \
  $(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS))

pnr: pnr-small pnr-slice-large $(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS))
	$(MAKE) --no-print-directory gls-small

pnr-check-flow:
	@if [[ -z "$(FLOW_HOME)" ]]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi

# Check one routed block against the sign-off limits, failing on any miss:
# $(1) report name of the block
define pnr_check
	python3 scripts/pnr_report.py --work $(PNR_OUT) --flow-home $(FLOW_HOME) $(1)
endef

# Harden one block of one build and check it: $(1) build, $(2) block module,
# $(3) report name.
# The flow names a block's abstract views after CORNERS, while its parent
# reads them as _typ, _slow and _fast. Link the names, with the slow view
# standing in for the typical one, which the parent reads only in synthesis.
define pnr_block
	@echo "=== pnr $(1) build: $(2)"
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$(1)/$(2)/config.mk generate_abstract
	@cd $(PNR_RESULTS)/blh_lbist_$(1)_$(2)/base && \
	  for view in WC BC; do \
	    if [[ ! -f $(2)_$$view.lib ]]; then echo "pnr: $(2)_$$view.lib is missing"; exit 1; fi; \
	  done && \
	  ln -sf $(2)_WC.lib $(2)_slow.lib && \
	  ln -sf $(2)_BC.lib $(2)_fast.lib && \
	  ln -sf $(2)_WC.lib $(2)_typ.lib
	$(call pnr_check,$(3))
	@echo "=== pnr $(1) build: $(2) done, results in $(PNR_RESULTS)/blh_lbist_$(1)_$(2)/base"
endef

pnr-slice-small: pnr-check-flow
	$(call pnr_block,small,blh_slice,slice-small)

pnr-slice-large: pnr-check-flow
	$(call pnr_block,large,blh_slice,slice-large)

$(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS)): pnr-central-large-%: pnr-check-flow
	$(call pnr_block,large,blh_$*,central-large-$*)

# Route the small build whole around its four slice macros
pnr-small: pnr-slice-small
	@echo "=== pnr small build: blh_lbist"
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/small/config.mk finish
	$(call pnr_check,small)
	@echo "=== pnr small build: blh_lbist done, results in $(PNR_RESULTS)/blh_lbist_small/base"

# Synthesize the small top around the slice macro, as pnr-small does first
synth-top-small: pnr-check-flow
	@for view in blh_slice.lef blh_slice_typ.lib; do \
	  file=$(PNR_RESULTS)/blh_lbist_small_blh_slice/base/$$view; \
	  if [[ ! -e $$file ]]; then echo "synth-top-small: $$file is missing, run make pnr-slice-small first"; exit 1; fi; \
	done
	@echo "=== synthesis small build: blh_lbist around its slice macros"
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/small/config.mk synth
	@echo "=== synthesis small build: blh_lbist done, netlist $(PNR_RESULTS)/blh_lbist_small/base/1_2_yosys.v"

# Summarize the routed blocks
PNR_REPORT_BLOCKS ?= slice-small small slice-large $(addprefix central-large-,$(LARGE_CENTRAL_UNITS))

pnr-report: pnr-check-flow
	python3 scripts/pnr_report.py --work $(PNR_OUT) --flow-home $(FLOW_HOME) $(PNR_REPORT_BLOCKS)

# Synthesize the large central blocks one at a time, then check their size
# and that every cut between them is flop-to-port
.PHONY: synth-central-large
synth-central-large: pnr-check-flow
	@for unit in $(LARGE_CENTRAL_UNITS); do \
	  echo "=== synthesis large build: blh_$$unit"; \
	  $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/large/blh_$$unit/config.mk synth || exit 1; \
	done
	python3 scripts/pnr_report.py --synth --work $(PNR_OUT) --flow-home $(FLOW_HOME) \
	  $(addprefix central-large-,$(LARGE_CENTRAL_UNITS))

# Time a synthesized large central block at the slow and fast corners with
# its own SDC, as make timing does for a whole build
BLOCK_TIMING_OUT ?= $(BUILD_DIR)/timing/large
BLOCK_TIMING := $(addprefix timing-central-large-,$(LARGE_CENTRAL_UNITS))

.PHONY: $(BLOCK_TIMING)

$(BLOCK_TIMING): timing-central-large-%: pnr-check-flow
	@config=$(CURDIR)/syn/large/blh_$*/config.mk; \
	netlist=$(PNR_RESULTS)/blh_lbist_large_blh_$*/base/1_2_yosys.v; \
	out=$(BLOCK_TIMING_OUT)/blh_$*; \
	if [[ ! -f $$netlist ]]; then echo "timing: $$netlist is missing, run make synth-central-large first"; exit 1; fi; \
	mkdir -p $$out; \
	for corner in WC BC; do \
	  libs=$$(make -s --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$$config \
	    WORK_HOME=$(CURDIR)/$(PNR_OUT) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
	  if [[ -z "$$libs" ]]; then echo "timing: no $$corner libraries"; exit 1; fi; \
	  BLH_BUILD=large-$* BLH_TOP=blh_$* BLH_CORNER=$$corner BLH_NETLIST=$$netlist BLH_LIBS="$$libs" \
	    BLH_SDC=syn/large/blh_$*/constraints.sdc BLH_SYN_DIR=$(CURDIR)/syn BLH_OUT=$$out \
	    sta -no_init -no_splash -exit syn/sta.tcl > $$out.$$corner.log 2>&1 \
	    || { tail -n 20 $$out.$$corner.log; exit 1; }; \
	  grep '^sta:' $$out.$$corner.log; \
	done; \
	python3 scripts/timing_report.py large-$*:$$out

# Gate-level runs of the small build in Icarus, from X. The testbench
# replays bist_e2e and reset_warm_short with the reference model's runs from
# the case file, and a Verilator run of the same testbench on the RTL shows
# that it passes before gates.
GLS_OUT ?= $(BUILD_DIR)/gls
GLS_TESTS ?= bist_e2e reset_warm_short
GLS_TIMEOUT ?= 7200
GLS_PLUSARGS ?=
GLS_CASE = dv/tests/cases/blh_gls_small.txt
GLS_TB = dv/gls/blh_gls_tb.v dv/gls/blh_gls_part.v syn/gls/blh_gls_known_chk.v
GLS_NETLISTS ?= $(PNR_RESULTS)/blh_lbist_small/base/6_final.v \
  $(PNR_RESULTS)/blh_lbist_small_blh_slice/base/6_final.v
GLS_SYNTH_NETLIST ?= $(BUILD_DIR)/syn/results/asap7/blh_lbist_small/base/1_2_yosys.v
GLS_STDCELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEQ_CELLS = $(wildcard $(GLS_STDCELLS)/*SEQ_RVT*.v)
# The flop models get a 10 ps clock-to-output delay. Every cell model has
# zero delay, so a flop whose clock passes more tree buffers than its
# driver's would take the driver's new value in the same time step.
GLS_FLOP_CELLS = $(GLS_OUT)/cells/asap7_seq_rvt_delayed.v
GLS_CELLS = $(filter-out $(GLS_SEQ_CELLS),$(wildcard $(GLS_STDCELLS)/*RVT*.v)) $(GLS_FLOP_CELLS) \
  $(GLS_STDCELLS)/empty.v syn/gls/fakeram7_64x256.v

.PHONY: gls-small gls-synth-small gls-rtl-small gls-cases

# Write the case file from the reference model
gls-cases:
	@echo "=== gls cases: build the generator"
	@mkdir -p $(GLS_OUT)/cases
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv -f dv/model/blh_model.f dv/gls/blh_gls_case_gen.sv \
	  --top-module blh_gls_case_gen --Mdir $(GLS_OUT)/cases/obj -o gen > $(GLS_OUT)/cases/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/cases/build.log; exit 1; }
	$(GLS_OUT)/cases/obj/gen +CASE=$(GLS_CASE)

# Compile the testbench with the netlists and run every test: $(1) name, $(2) netlists
define gls_run
	@for netlist in $(2); do \
	  if [[ ! -f $$netlist ]]; then echo "gls $(1): $$netlist is missing"; exit 1; fi; \
	done
	@if [[ ! -d $(GLS_STDCELLS) ]]; then echo "gls $(1): no ASAP7 cell models in $(GLS_STDCELLS)"; exit 1; fi
	@if [[ -z "$(GLS_SEQ_CELLS)" ]]; then echo "gls $(1): no ASAP7 flop models in $(GLS_STDCELLS)"; exit 1; fi
	@echo "=== gls $(1): flop models with a 10 ps clock-to-output delay"
	@mkdir -p $(GLS_OUT)/cells
	@sed -E 's/^([[:space:]]*)buf \((QN?), /\1buf #(0.01) (\2, /' $(GLS_SEQ_CELLS) > $(GLS_FLOP_CELLS)
	@if grep -qE '^[[:space:]]*buf \(QN?,' $(GLS_FLOP_CELLS) || ! grep -q 'buf #(0.01) (Q' $(GLS_FLOP_CELLS); then \
	  echo "gls $(1): the flop models in $(GLS_SEQ_CELLS) did not take the output delay"; exit 1; \
	fi
	@echo "=== gls $(1): compile"
	@mkdir -p $(GLS_OUT)/$(1)
	iverilog -g2012 -o $(GLS_OUT)/$(1)/sim -s blh_gls_tb $(GLS_CELLS) $(2) $(GLS_TB) \
	  > $(GLS_OUT)/$(1)/compile.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/$(1)/compile.log; echo "gls $(1): Icarus could not compile"; exit 1; }
	@status=0; \
	for test in $(GLS_TESTS); do \
	  echo "=== gls $(1): $$test"; \
	  log=$(GLS_OUT)/$(1)/$$test.log; \
	  start=$$(date +%s); \
	  timeout $(GLS_TIMEOUT) stdbuf -oL vvp -n $(GLS_OUT)/$(1)/sim +TEST=$$test +CASE=$(GLS_CASE) \
	    $(GLS_PLUSARGS) > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|GLS:)|ERROR' $$log | head -n 16; \
	  if grep -q '^PASS' $$log && grep -q '^GLS: PASS' $$log; then \
	    echo "gls $(1) $$test: PASS in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "gls $(1) $$test: FAIL, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status
endef

# Routed small build: the top and its slice macro
gls-small: pnr-check-flow
	$(call gls_run,small,$(GLS_NETLISTS))

# Synthesized small build, before layout
gls-synth-small: pnr-check-flow
	$(call gls_run,synth-small,$(GLS_SYNTH_NETLIST))

# The same testbench on the RTL in Verilator
gls-rtl-small:
	@echo "=== gls rtl-small: build"
	@mkdir -p $(GLS_OUT)/rtl-small
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps \
	  --x-assign unique --x-initial unique -j 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -f rtl/blh_lbist_small.f -f $(CHK_LIST) $(GLS_TB) --top-module blh_gls_tb \
	  --Mdir $(GLS_OUT)/rtl-small/obj -o sim > $(GLS_OUT)/rtl-small/build.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/rtl-small/build.log; exit 1; }
	@status=0; \
	for test in $(GLS_TESTS); do \
	  echo "=== gls rtl-small: $$test"; \
	  log=$(GLS_OUT)/rtl-small/$$test.log; \
	  $(GLS_OUT)/rtl-small/obj/sim +TEST=$$test +CASE=$(GLS_CASE) +verilator+seed+$(SEED) \
	    +verilator+rand+reset+2 $(GLS_PLUSARGS) > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|GLS:)|ERROR|%Error' $$log | head -n 16; \
	  if grep -q '^PASS' $$log && ! grep -q '%Error' $$log; then \
	    echo "gls rtl-small $$test: PASS"; \
	  else \
	    echo "gls rtl-small $$test: FAIL, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status
