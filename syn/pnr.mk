# Layout with the OpenROAD flow

PNR_OUT ?= $(BUILD_DIR)/pnr
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  WORK_HOME=$(CURDIR)/$(PNR_OUT) NUM_CORES=$(NUM_CORES)
PNR_RESULTS = $(PNR_OUT)/results/asap7
LARGE_CENTRAL_UNITS := access scheduler diag fabric

.PHONY: pnr pnr-small pnr-slice-small pnr-slice-large pnr-report \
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
