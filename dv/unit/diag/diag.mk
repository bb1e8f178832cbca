# Diag unit test, both builds

include dv/unit/unit.mk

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
	+incdir+dv/unit/diag +incdir+dv/unit/common rtl/lint_waivers.vlt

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

# Run a diag testbench and look for its own PASS line
define diag_run
@echo "== run $(1) ($*)"
@rm -f $(<D)/coverage.dat; \
  $< +seed=$(DIAG_SEED) $(call coverage_file,$(<D)/coverage.dat) > $(<D)/run.log 2>&1; \
  status=$$?; cat $(<D)/run.log; \
  test $$status -eq 0 && grep -q '^PASS: $(1)' $(<D)/run.log
endef

$(DIAG_BUILD_DIR)/record-%/Vblh_diag_record_tb: $(DIAG_RECORD_RTL) dv/unit/diag/blh_diag_record_tb.sv rtl/build/%/blh_build_pkg.sv \
		$(COVERAGE_SOURCES)
	$(call unit_build,diag record path test,$(DIAG_VERILATOR) $(DIAG_RECORD_FLAGS),$(sim_make_flags),$(DIAG_RECORD_RTL) dv/unit/diag/blh_diag_record_tb.sv)

test-diag-record-%: $(DIAG_BUILD_DIR)/record-%/Vblh_diag_record_tb
	$(call diag_run,diag record path test)

$(DIAG_BUILD_DIR)/%/Vblh_diag_tb: $(DIAG_RTL) $(DIAG_TB) dv/unit/diag/blh_diag_env.svh \
		dv/unit/common/blh_unit_random.svh rtl/build/%/blh_build_pkg.sv \
		$(COVERAGE_SOURCES)
	$(call unit_build,diag unit test,$(DIAG_VERILATOR) $(DIAG_FLAGS),$(sim_make_flags),$(DIAG_RTL) $(DIAG_TB))

test-diag-%: $(DIAG_BUILD_DIR)/%/Vblh_diag_tb
	$(call diag_run,diag unit test)
