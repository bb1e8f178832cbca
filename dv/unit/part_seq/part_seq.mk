# Partition sequencer unit test, both builds

include dv/unit/unit.mk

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
	$(call unit_tb_recipe,part_seq,$(PART_SEQ_OUT),blh_part_seq_tb,$(PART_SEQ_SRC),$(PART_SEQ_SEED))
