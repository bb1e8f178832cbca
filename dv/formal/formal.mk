# Formal proofs with SymbiYosys

FORMAL_HARNESS ?= *
FORMAL_SBY ?= $(sort $(wildcard dv/formal/$(FORMAL_HARNESS)/*.sby))
FORMAL_JOBS ?= 4
FORMAL_OUT ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 900

.PHONY: formal

# Run every task of every harness, FORMAL_JOBS at a time
formal:
	python3 scripts/formal.py --jobs $(FORMAL_JOBS) --out $(FORMAL_OUT) \
	  --timeout $(FORMAL_TIMEOUT) $(FORMAL_SBY)
