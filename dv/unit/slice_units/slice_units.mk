# Scan engine unit tests, both builds

include dv/coverage/coverage.mk

SLICE_UNITS_BUILDS := small large
SLICE_UNITS_TESTS := blh_prpg_tb blh_compactor_tb blh_clk_ctrl_tb blh_slice_smoke_tb \
	blh_slice_stream_tb \
	blh_slice_ate_tb
SLICE_UNITS_SEED ?= 1
SLICE_UNITS_OUT ?= build/slice_units

SLICE_UNITS_SRC = rtl/blh_pkg.sv \
	rtl/common/blh_sync.sv \
	rtl/common/blh_reset_sync.sv \
	rtl/common/blh_fifo.sv \
	rtl/common/blh_pipe.sv \
	rtl/slice/blh_part_seq.sv \
	rtl/slice/blh_part_guard.sv \
	rtl/slice/blh_clk_ctrl.sv \
	rtl/slice/blh_pat_seq.sv \
	rtl/slice/blh_prpg.sv \
	rtl/slice/blh_decomp.sv \
	rtl/slice/blh_compactor.sv \
	rtl/slice/blh_misr.sv \
	rtl/slice/blh_slice.sv \
	rtl/chk/blh_fifo_chk.sv \
	rtl/chk/blh_common_binds.sv \
	rtl/chk/blh_slice_chk.sv \
	rtl/chk/blh_slice_reset_chk.sv \
	rtl/chk/blh_pat_drain_chk.sv \
	rtl/chk/blh_slice_binds.sv

# Reference model and shared plumbing of the testbenches
SLICE_UNITS_TB_SRC = +incdir+dv/unit/slice_units -f dv/model/blh_model.f

# Runs that fail today, as <build>-<testbench>, each listed in the README's known issues
SLICE_UNITS_KNOWN_FAILING ?=

SLICE_UNITS_TARGETS := $(foreach build,$(SLICE_UNITS_BUILDS),\
	$(addprefix test-slice-units-$(build)-,$(SLICE_UNITS_TESTS)))

.PHONY: test-slice-units $(SLICE_UNITS_TARGETS)

test-slice-units: $(SLICE_UNITS_TARGETS)
	@echo "[slice_units] PASS: $(words $(SLICE_UNITS_TARGETS)) tests in both builds"

# Target names are test-slice-units-<build>-<testbench>
$(SLICE_UNITS_TARGETS): test-slice-units-%:
	@stem=$*; build=$${stem%%-*}; test=$${stem#*-}; \
	  out=$(SLICE_UNITS_OUT)/$$build/$$test; mkdir -p $$out; \
	  echo "[slice_units] building $$test ($$build build)"; \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique --build-jobs 2 -j 2 $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
	    --top-module $$test --Mdir $$out/obj -o sim \
	    rtl/build/$$build/blh_build_pkg.sv $(SLICE_UNITS_SRC) $(SLICE_UNITS_TB_SRC) \
	    dv/unit/slice_units/$$test.sv $(COVERAGE_SOURCES) \
	    > $$out/build.log 2>&1 || { tail -n 30 $$out/build.log; exit 1; }; \
	  echo "[slice_units] running $$test ($$build build), seed $(SLICE_UNITS_SEED)"; \
	  rm -f $$out/coverage.dat; \
	  $$out/obj/sim +verilator+seed+$(SLICE_UNITS_SEED) +verilator+rand+reset+2 \
	    $(call coverage_file,$$out/coverage.dat) > $$out/run.log 2>&1; \
	  status=$$?; grep -v '^- ' $$out/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $$out/run.log; then \
	    if [[ " $(SLICE_UNITS_KNOWN_FAILING) " == *" $$build-$$test "* ]]; then \
	      echo "[slice_units] FAIL $$test ($$build build), a listed known issue"; exit 0; fi; \
	    echo "[slice_units] FAIL $$test ($$build build)"; exit 1; fi
