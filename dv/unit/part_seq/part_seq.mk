# Partition sequencer unit test, both builds

include dv/coverage/coverage.mk

PART_SEQ_BUILDS := small large
PART_SEQ_SEED ?= 1
PART_SEQ_OUT ?= build/part_seq

PART_SEQ_SRC = rtl/blh_pkg.sv \
	rtl/common/blh_sync.sv \
	rtl/common/blh_sync_hold.sv \
	rtl/common/blh_reset_sync.sv \
	rtl/common/blh_reset_ctrl.sv \
	rtl/slice/blh_part_guard.sv \
	rtl/slice/blh_part_seq.sv \
	rtl/chk/blh_part_seq_chk.sv \
	dv/unit/part_seq/blh_part_seq_tb_partition.sv \
	dv/unit/part_seq/blh_part_seq_tb_engine.sv \
	dv/unit/part_seq/blh_part_seq_tb.sv

.PHONY: test-part-seq $(addprefix test-part-seq-,$(PART_SEQ_BUILDS))

test-part-seq: $(addprefix test-part-seq-,$(PART_SEQ_BUILDS))

$(addprefix test-part-seq-,$(PART_SEQ_BUILDS)): test-part-seq-%:
	@echo "[part_seq] building the $* testbench"
	@mkdir -p $(PART_SEQ_OUT)/$*
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --build-jobs 2 -j 2 $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) \
	  --top-module blh_part_seq_tb --Mdir $(PART_SEQ_OUT)/$*/obj -o sim \
	  rtl/build/$*/blh_build_pkg.sv $(PART_SEQ_SRC) $(COVERAGE_SOURCES) > $(PART_SEQ_OUT)/$*/build.log 2>&1 \
	  || { tail -n 30 $(PART_SEQ_OUT)/$*/build.log; exit 1; }
	@echo "[part_seq] running the $* testbench, seed $(PART_SEQ_SEED)"
	rm -f $(PART_SEQ_OUT)/$*/coverage.dat
	$(PART_SEQ_OUT)/$*/obj/sim +verilator+seed+$(PART_SEQ_SEED) +verilator+rand+reset+2 \
	  $(call coverage_file,$(PART_SEQ_OUT)/$*/coverage.dat) \
	  | tee $(PART_SEQ_OUT)/$*/run.log
	@grep -q '^PASS' $(PART_SEQ_OUT)/$*/run.log
