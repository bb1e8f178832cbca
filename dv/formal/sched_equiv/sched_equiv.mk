# Scheduler equivalence with an earlier revision, run by hand

# Gold revision, the last one before the selector's mask enable
SCHED_EQUIV_REV ?= d12dd547d3639325f837aea024b28f7b4e1f6cab
SCHED_EQUIV_OUT ?= $(BUILD_DIR)/sched-equiv
# Both sides read the gold revision's packages, so only the scheduler's own
# sources differ
SCHED_EQUIV_PACKAGES = rtl/blh_pkg.sv
SCHED_EQUIV_SOURCES = rtl/common/blh_pipe.sv \
	rtl/common/blh_rr_arb.sv \
	rtl/sched/blh_sched_pkg.sv \
	rtl/sched/blh_sched_select.sv \
	rtl/sched/blh_sched_request.sv \
	rtl/sched/blh_sched_budget.sv \
	rtl/sched/blh_sched_admit.sv \
	rtl/sched/blh_scheduler.sv

.PHONY: sched-equiv

sched-equiv: $(addprefix sched-equiv-,$(BUILDS))

sched-equiv-%:
	@echo "=== sched-equiv $* build: gold from $(SCHED_EQUIV_REV), gate from the work tree"
	@rm -rf $(SCHED_EQUIV_OUT)/$*
	@mkdir -p $(SCHED_EQUIV_OUT)/$*/gold $(SCHED_EQUIV_OUT)/$*/gate
	@for file in rtl/build/$*/blh_build_pkg.sv $(SCHED_EQUIV_PACKAGES); do \
	  git show $(SCHED_EQUIV_REV):$$file > $(SCHED_EQUIV_OUT)/$*/gold/$$(basename $$file) || exit 1; \
	  cp $(SCHED_EQUIV_OUT)/$*/gold/$$(basename $$file) $(SCHED_EQUIV_OUT)/$*/gate/ || exit 1; \
	done
	@for file in $(SCHED_EQUIV_SOURCES); do \
	  git show $(SCHED_EQUIV_REV):$$file > $(SCHED_EQUIV_OUT)/$*/gold/$$(basename $$file) || exit 1; \
	  cp $$file $(SCHED_EQUIV_OUT)/$*/gate/ || exit 1; \
	done
	@start=$$(date +%s); \
	cd $(SCHED_EQUIV_OUT)/$* && TMPDIR=/tmp eqy -j 2 -f $(CURDIR)/dv/formal/sched_equiv/sched_equiv.eqy -d eqy > eqy.log 2>&1; \
	status=$$?; grep -E 'Failed|DONE' eqy.log; \
	echo "=== sched-equiv $*: exit status $$status after $$(( $$(date +%s) - start )) s, log in $(SCHED_EQUIV_OUT)/$*/eqy.log"; \
	exit $$status
