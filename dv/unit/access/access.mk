# Access unit testbench, included by the root Makefile

include dv/coverage/coverage.mk

ACCESS_BUILDS := large small
ACCESS_SEED ?= 1
ACCESS_OUT ?= build/access
# Further plusargs of the run. The mutant runs add +stop_at_error.
ACCESS_PLUSARGS ?=

.PHONY: test-access $(addprefix test-access-,$(ACCESS_BUILDS))

test-access: $(addprefix test-access-,$(ACCESS_BUILDS))

$(addprefix test-access-,$(ACCESS_BUILDS)): test-access-%:
	@mkdir -p $(ACCESS_OUT)
	@echo "[access] building the $* testbench"
	verilator --binary --timing --assert --no-sched-zero-delay --timescale 1ns/1ps --top-module tb_access \
	  $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
	  -Mdir $(ACCESS_OUT)/obj_$* --build-jobs 2 -o tb_access \
	  rtl/build/$*/blh_build_pkg.sv -f dv/unit/access/access.f $(COVERAGE_SOURCES) > $(ACCESS_OUT)/build_$*.log 2>&1 \
	  || (tail -40 $(ACCESS_OUT)/build_$*.log; exit 1)
	@echo "[access] running the $* testbench, seed $(ACCESS_SEED)"
	rm -f $(ACCESS_OUT)/coverage_$*.dat
	$(ACCESS_OUT)/obj_$*/tb_access +seed=$(ACCESS_SEED) $(ACCESS_PLUSARGS) $(call coverage_file,$(ACCESS_OUT)/coverage_$*.dat) \
	  | tee $(ACCESS_OUT)/run_$*.log
	@grep -q "^PASS" $(ACCESS_OUT)/run_$*.log
