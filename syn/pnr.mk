# Layout with the OpenROAD flow

PNR_OUT ?= $(BUILD_DIR)/pnr
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  WORK_HOME=$(CURDIR)/$(PNR_OUT) NUM_CORES=$(NUM_CORES)
PNR_RESULTS = $(PNR_OUT)/results/asap7
LARGE_CENTRAL_UNITS := access scheduler diag fabric

.PHONY: pnr pnr-check-flow pnr-small pnr-slice-small pnr-slice-large pnr-report \
  $(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS))

pnr: pnr-small pnr-slice-large $(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS))

pnr-check-flow:
	@if [[ -z "$(FLOW_HOME)" ]]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi

# Harden one block of one build: $(1) build, $(2) block module.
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
	@echo "=== pnr $(1) build: $(2) done, results in $(PNR_RESULTS)/blh_lbist_$(1)_$(2)/base"
endef

pnr-slice-small: pnr-check-flow
	$(call pnr_block,small,blh_slice)

pnr-slice-large: pnr-check-flow
	$(call pnr_block,large,blh_slice)

$(addprefix pnr-central-large-,$(LARGE_CENTRAL_UNITS)): pnr-central-large-%: pnr-check-flow
	$(call pnr_block,large,blh_$*)

# Route the small build whole around its four slice macros
pnr-small: pnr-slice-small
	@echo "=== pnr small build: blh_lbist"
	$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/small/config.mk finish
	@echo "=== pnr small build: blh_lbist done, results in $(PNR_RESULTS)/blh_lbist_small/base"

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

# Run top-level tests on the routed small netlist in Icarus, from X
GLS_OUT ?= $(BUILD_DIR)/gls/small
GLS_TESTS ?= bist_e2e reset_warm_short
GLS_TIMEOUT ?= 7200
GLS_NETLISTS = $(PNR_RESULTS)/blh_lbist_small/base/6_final.v \
  $(PNR_RESULTS)/blh_lbist_small_blh_slice/base/6_final.v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
  $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv
GLS_PACKAGES = $(filter %_pkg.sv,$(shell grep -v -E '^[[:space:]]*(//|\#|$$)' rtl/blh_lbist_small.f))

.PHONY: gls-small
gls-small: pnr-check-flow
	@for netlist in $(GLS_NETLISTS); do \
	  if [[ ! -f $$netlist ]]; then echo "gls-small: $$netlist is missing, run make pnr-small first"; exit 1; fi; \
	done
	@echo "=== gls small build: compile"
	@mkdir -p $(GLS_OUT)
	@grep -v '\.c$$' dv/tb/blh_tb_top.f > $(GLS_OUT)/tb.f
	iverilog -g2012 -o $(GLS_OUT)/sim -s blh_tb_top -s blh_gls_known_chk \
	  $(GLS_CELLS) $(GLS_NETLISTS) $(GLS_PACKAGES) $(call top_sample_pkg,small) $(call top_sample,small) \
	  -f $(GLS_OUT)/tb.f syn/gls/blh_gls_known_chk.v > $(GLS_OUT)/compile.log 2>&1 \
	  || { tail -n 30 $(GLS_OUT)/compile.log; echo "gls-small: Icarus could not compile the testbench"; exit 1; }
	@status=0; \
	for test in $(GLS_TESTS); do \
	  echo "=== gls small build: $$test"; \
	  log=$(GLS_OUT)/$$test.log; \
	  mkdir -p $(GLS_OUT)/$$test; \
	  timeout $(GLS_TIMEOUT) vvp -n $(GLS_OUT)/sim +TEST=$$test +OUT=$(GLS_OUT)/$$test > $$log 2>&1 || status=1; \
	  grep -E '^(PASS|FAIL|GLS:)|ERROR' $$log | head -n 16; \
	  grep -q '^PASS' $$log && grep -q '^GLS: PASS' $$log || { echo "gls $$test: FAIL"; status=1; }; \
	done; \
	exit $$status
