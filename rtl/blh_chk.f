rtl/chk/blh_access_chk.sv
rtl/chk/blh_diag_chk.sv
rtl/chk/blh_fabric_chk.sv
rtl/chk/blh_reach_stage_chk.sv
rtl/chk/blh_fifo_chk.sv
rtl/chk/blh_part_seq_chk.sv
rtl/chk/blh_pat_drain_chk.sv
rtl/chk/blh_reset_ctrl_chk.sv
rtl/chk/blh_rr_arb_chk.sv
rtl/chk/blh_scheduler_chk.sv
rtl/chk/blh_slice_chk.sv
rtl/chk/blh_slice_reset_chk.sv
rtl/chk/blh_common_binds.sv
rtl/chk/blh_slice_binds.sv
