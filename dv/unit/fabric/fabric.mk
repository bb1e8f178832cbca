# Slice fabric unit test, both builds

include dv/coverage/coverage.mk

FABRIC_BUILDS := small large
FABRIC_SEED ?= 1
FABRIC_OUT ?= build/fabric

FABRIC_SRC = rtl/blh_pkg.sv \
	rtl/common/blh_pipe.sv \
	rtl/common/blh_fifo.sv \
	rtl/common/blh_rr_arb.sv \
	rtl/chk/blh_fifo_chk.sv \
	rtl/chk/blh_reset_ctrl_chk.sv \
	rtl/chk/blh_common_binds.sv \
	rtl/fabric/blh_fabric_record.sv \
	rtl/fabric/blh_fabric_prefetch.sv \
	rtl/fabric/blh_fabric_ate.sv \
	rtl/fabric/blh_fabric.sv \
	rtl/chk/blh_fabric_chk.sv \
	dv/unit/fabric/blh_fabric_tb.sv

.PHONY: test-fabric $(addprefix test-fabric-,$(FABRIC_BUILDS))

test-fabric: $(addprefix test-fabric-,$(FABRIC_BUILDS))

$(addprefix test-fabric-,$(FABRIC_BUILDS)): test-fabric-%:
	@echo "[fabric] building the $* testbench"
	@mkdir -p $(FABRIC_OUT)/$*
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --build-jobs 2 -j 2 $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
	  --top-module blh_fabric_tb --Mdir $(FABRIC_OUT)/$*/obj -o sim \
	  rtl/build/$*/blh_build_pkg.sv $(FABRIC_SRC) $(COVERAGE_SOURCES) > $(FABRIC_OUT)/$*/build.log 2>&1 \
	  || { tail -n 30 $(FABRIC_OUT)/$*/build.log; exit 1; }
	@echo "[fabric] running the $* testbench, seed $(FABRIC_SEED)"
	rm -f $(FABRIC_OUT)/$*/coverage.dat
	$(FABRIC_OUT)/$*/obj/sim +verilator+seed+$(FABRIC_SEED) +verilator+rand+reset+2 \
	  $(call coverage_file,$(FABRIC_OUT)/$*/coverage.dat) \
	  | tee $(FABRIC_OUT)/$*/run.log
	@grep -q '^PASS' $(FABRIC_OUT)/$*/run.log
