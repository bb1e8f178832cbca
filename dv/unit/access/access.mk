# Access unit testbench, included by the root Makefile

include dv/coverage/coverage.mk

ACCESS_BUILDS := large small
ACCESS_SEED ?= 1
ACCESS_OUT ?= build/access
# Further plusargs of the run. The mutant runs add +stop_at_error.
ACCESS_PLUSARGS ?=
# Start states of the power-up runs, which end after the first TAP accesses
ACCESS_POWER_UP_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16

.PHONY: test-access $(addprefix test-access-,$(ACCESS_BUILDS))

test-access: $(addprefix test-access-,$(ACCESS_BUILDS))

$(addprefix test-access-,$(ACCESS_BUILDS)): test-access-%:
	@mkdir -p $(ACCESS_OUT)
	@echo "[access] building the $* testbench"
	verilator --binary --timing --assert --no-sched-zero-delay --timescale 1ns/1ps --top-module tb_access \
	  --x-assign unique --x-initial unique \
	  $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
	  -Mdir $(ACCESS_OUT)/obj_$* --build-jobs 2 -o tb_access \
	  rtl/build/$*/blh_build_pkg.sv -f dv/unit/access/access.f $(COVERAGE_SOURCES) > $(ACCESS_OUT)/build_$*.log 2>&1 \
	  || (tail -40 $(ACCESS_OUT)/build_$*.log; exit 1)
	@echo "[access] running the $* testbench, seed $(ACCESS_SEED)"
	rm -f $(ACCESS_OUT)/coverage_$*.dat
	$(ACCESS_OUT)/obj_$*/tb_access +seed=$(ACCESS_SEED) +verilator+rand+reset+2 +verilator+seed+$(ACCESS_SEED) \
	  $(ACCESS_PLUSARGS) $(call coverage_file,$(ACCESS_OUT)/coverage_$*.dat) \
	  | tee $(ACCESS_OUT)/run_$*.log
	@grep -q "^PASS" $(ACCESS_OUT)/run_$*.log
	@echo "[access] power-up runs of the $* testbench, start states $(strip $(ACCESS_POWER_UP_SEEDS))"
	@failed=0; for start in $(ACCESS_POWER_UP_SEEDS); do \
	  $(ACCESS_OUT)/obj_$*/tb_access +seed=$(ACCESS_SEED) +power_up_only +verilator+rand+reset+2 \
	    +verilator+seed+$$start $(ACCESS_PLUSARGS) $(call coverage_file,$(ACCESS_OUT)/power_up_$*.dat) \
	    > $(ACCESS_OUT)/power_up_$*_$$start.log 2>&1; \
	  if grep -q "^PASS" $(ACCESS_OUT)/power_up_$*_$$start.log; then \
	    echo "[access] power-up start state $$start passed"; \
	  else \
	    echo "[access] power-up start state $$start failed:"; \
	    grep -m 3 -E "Error|ERROR|FAIL" $(ACCESS_OUT)/power_up_$*_$$start.log; \
	    failed=1; \
	  fi; \
	done; exit $$failed
