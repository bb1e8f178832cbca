# Slice fabric unit test, both builds

include dv/unit/unit.mk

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
	rtl/fabric/blh_reach_stage.sv \
	rtl/chk/blh_fabric_chk.sv \
	rtl/chk/blh_reach_stage_chk.sv \
	dv/unit/fabric/blh_fabric_tb.sv

.PHONY: test-fabric $(addprefix test-fabric-,$(FABRIC_BUILDS))

test-fabric: $(addprefix test-fabric-,$(FABRIC_BUILDS))

$(addprefix test-fabric-,$(FABRIC_BUILDS)): test-fabric-%:
	$(call unit_tb_recipe,fabric,$(FABRIC_OUT),blh_fabric_tb,$(FABRIC_SRC),$(FABRIC_SEED))
