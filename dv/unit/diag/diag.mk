# Diag unit test, both builds

include dv/coverage/coverage.mk

DIAG_BUILD_DIR ?= build/sched/diag
DIAG_SEED ?= 1
DIAG_VERILATOR ?= verilator
DIAG_BUILDS := small large

DIAG_RTL = rtl/blh_pkg.sv \
	rtl/common/blh_fifo.sv \
	rtl/common/blh_rr_arb.sv \
	rtl/diag/blh_diag.sv \
	rtl/chk/blh_fifo_chk.sv \
	rtl/chk/blh_diag_chk.sv

DIAG_TB = dv/unit/diag/blh_diag_if.sv \
	dv/unit/diag/blh_diag_tb_pkg.sv \
	dv/unit/diag/blh_diag_tb.sv

DIAG_FLAGS = --binary --timing --assert -Wall -Wno-lint -Wno-style \
	--build-jobs 2 -j 2 --top-module blh_diag_tb \
	+incdir+dv/unit/diag rtl/lint_waivers.vlt

DIAG_RECORD_RTL = rtl/blh_pkg.sv \
	rtl/common/blh_fifo.sv \
	rtl/common/blh_rr_arb.sv \
	rtl/fabric/blh_fabric_record.sv \
	rtl/diag/blh_diag.sv \
	rtl/chk/blh_fifo_chk.sv \
	rtl/chk/blh_diag_chk.sv

DIAG_RECORD_FLAGS = --binary --timing --assert -Wall -Wno-lint -Wno-style \
	--build-jobs 2 -j 2 --top-module blh_diag_record_tb rtl/lint_waivers.vlt

.PHONY: test-diag

test-diag: $(addprefix test-diag-,$(DIAG_BUILDS)) $(addprefix test-diag-record-,$(DIAG_BUILDS))

$(DIAG_BUILD_DIR)/record-%/Vblh_diag_record_tb: $(DIAG_RECORD_RTL) dv/unit/diag/blh_diag_record_tb.sv rtl/build/%/blh_build_pkg.sv \
		$(COVERAGE_SOURCES)
	@echo "== build diag record path test ($*)"
	@mkdir -p $(DIAG_BUILD_DIR)/record-$*
	$(DIAG_VERILATOR) $(DIAG_RECORD_FLAGS) $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) --Mdir $(DIAG_BUILD_DIR)/record-$* \
		rtl/build/$*/blh_build_pkg.sv $(DIAG_RECORD_RTL) dv/unit/diag/blh_diag_record_tb.sv \
		$(COVERAGE_SOURCES)

test-diag-record-%: $(DIAG_BUILD_DIR)/record-%/Vblh_diag_record_tb
	@echo "== run diag record path test ($*)"
	@rm -f $(DIAG_BUILD_DIR)/record-$*/coverage.dat; \
		$< +seed=$(DIAG_SEED) $(call coverage_file,$(DIAG_BUILD_DIR)/record-$*/coverage.dat) \
		> $(DIAG_BUILD_DIR)/record-$*/run.log 2>&1; \
		status=$$?; cat $(DIAG_BUILD_DIR)/record-$*/run.log; \
		test $$status -eq 0 && grep -q '^PASS: diag record path test' $(DIAG_BUILD_DIR)/record-$*/run.log

$(DIAG_BUILD_DIR)/%/Vblh_diag_tb: $(DIAG_RTL) $(DIAG_TB) dv/unit/diag/blh_diag_env.svh rtl/build/%/blh_build_pkg.sv \
		$(COVERAGE_SOURCES)
	@echo "== build diag unit test ($*)"
	@mkdir -p $(DIAG_BUILD_DIR)/$*
	$(DIAG_VERILATOR) $(DIAG_FLAGS) $(COVERAGE_FLAGS) $(SIM_FLAGS) $(sim_make_flags) --Mdir $(DIAG_BUILD_DIR)/$* \
		rtl/build/$*/blh_build_pkg.sv $(DIAG_RTL) $(DIAG_TB) $(COVERAGE_SOURCES)

test-diag-%: $(DIAG_BUILD_DIR)/%/Vblh_diag_tb
	@echo "== run diag unit test ($*)"
	@rm -f $(DIAG_BUILD_DIR)/$*/coverage.dat; \
		$< +seed=$(DIAG_SEED) $(call coverage_file,$(DIAG_BUILD_DIR)/$*/coverage.dat) \
		> $(DIAG_BUILD_DIR)/$*/run.log 2>&1; \
		status=$$?; cat $(DIAG_BUILD_DIR)/$*/run.log; \
		test $$status -eq 0 && grep -q '^PASS: diag unit test' $(DIAG_BUILD_DIR)/$*/run.log
