# Scheduler unit test, both builds

include dv/unit/unit.mk

SCHED_BUILD_DIR ?= build/sched
# Seeds run in each build, or the one given as SCHED_SEED
SCHED_SEEDS ?= $(or $(SCHED_SEED),1 2)
SCHED_VERILATOR ?= verilator
SCHED_BUILDS := small large

SCHED_RTL = rtl/blh_pkg.sv \
	rtl/common/blh_pipe.sv \
	rtl/common/blh_rr_arb.sv \
	rtl/sched/blh_sched_pkg.sv \
	rtl/sched/blh_sched_select.sv \
	rtl/sched/blh_sched_request.sv \
	rtl/sched/blh_sched_budget.sv \
	rtl/sched/blh_sched_admit.sv \
	rtl/sched/blh_scheduler.sv \
	rtl/chk/blh_scheduler_chk.sv

SCHED_TB = dv/unit/sched/blh_sched_model_pkg.sv \
	dv/unit/sched/blh_sched_if.sv \
	dv/unit/sched/blh_sched_tb_pkg.sv \
	dv/unit/sched/blh_sched_tb.sv

SCHED_TB_DEPS = $(SCHED_TB) \
	dv/unit/sched/blh_sched_scoreboard.svh \
	dv/unit/sched/blh_sched_test.svh \
	dv/unit/sched/blh_sched_rerequest.svh \
	dv/unit/sched/blh_sched_cancel_request.svh \
	dv/unit/sched/blh_sched_prio_write.svh \
	dv/unit/common/blh_unit_random.svh \
	dv/model/blh_sched_model.svh

# The scheduler runs carry a reference model whose search is slow at -O0
SCHED_OPT ?= -O1

SCHED_FLAGS = --binary --timing --assert -Wall -Wno-lint -Wno-style \
	--build-jobs 2 -j 2 --top-module blh_sched_tb \
	+incdir+dv/unit/sched +incdir+dv/unit/common +incdir+dv/model rtl/lint_waivers.vlt

.PHONY: test-sched

test-sched: $(addprefix test-sched-,$(SCHED_BUILDS))

$(SCHED_BUILD_DIR)/%/Vblh_sched_tb: $(SCHED_RTL) $(SCHED_TB_DEPS) rtl/build/%/blh_build_pkg.sv \
		$(COVERAGE_SOURCES)
	$(call unit_build,scheduler unit test,$(SCHED_VERILATOR) $(SCHED_FLAGS),$(call sim_make_flags_at,$(SCHED_OPT)),$(SCHED_RTL) $(SCHED_TB))

test-sched-%: $(SCHED_BUILD_DIR)/%/Vblh_sched_tb
	@for seed in $(SCHED_SEEDS); do \
		echo "== run scheduler unit test ($*, seed $$seed)"; \
		out=$(SCHED_BUILD_DIR)/$*/seed$$seed; mkdir -p $$out; rm -f $$out/coverage.dat; \
		start=$$(date +%s); \
		$< +seed=$$seed $(call coverage_file,$$out/coverage.dat) > $$out/run.log 2>&1; \
		status=$$?; cat $$out/run.log; \
		echo "== scheduler unit test ($*, seed $$seed) took $$(( $$(date +%s) - start )) s"; \
		test $$status -eq 0 && grep -q '^PASS: scheduler unit test' $$out/run.log || exit 1; \
	done
