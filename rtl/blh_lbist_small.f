rtl/build/small/blh_build_pkg.sv
rtl/blh_pkg.sv
rtl/access/blh_access_pkg.sv
rtl/common/blh_sync.sv
rtl/common/blh_sync_hold.sv
rtl/common/blh_reset_sync.sv
rtl/common/blh_reset_ctrl.sv
rtl/common/blh_pipe.sv
rtl/common/blh_fifo.sv
rtl/common/blh_rr_arb.sv
rtl/common/blh_ram_1p.sv
rtl/access/blh_reg_decode.sv
rtl/access/blh_table_stage.sv
rtl/access/blh_regfile.sv
rtl/access/blh_apb_slave.sv
rtl/access/blh_tap_ctrl.sv
rtl/access/blh_tap_bridge.sv
rtl/access/blh_window_ram.sv
rtl/access/blh_crc32c.sv
rtl/access/blh_snapshot.sv
rtl/access/blh_access.sv
rtl/diag/blh_diag.sv
rtl/sched/blh_sched_pkg.sv
rtl/sched/blh_sched_select.sv
rtl/sched/blh_sched_request.sv
rtl/sched/blh_sched_budget.sv
rtl/sched/blh_sched_admit.sv
rtl/sched/blh_scheduler.sv
rtl/fabric/blh_fabric_record.sv
rtl/fabric/blh_fabric_prefetch.sv
rtl/fabric/blh_fabric_ate.sv
rtl/fabric/blh_fabric.sv
rtl/fabric/blh_reach_stage.sv
rtl/slice/blh_part_guard.sv
rtl/slice/blh_part_seq.sv
rtl/slice/blh_prpg.sv
rtl/slice/blh_decomp.sv
rtl/slice/blh_compactor.sv
rtl/slice/blh_misr.sv
rtl/slice/blh_clk_ctrl.sv
rtl/slice/blh_pat_seq.sv
rtl/slice/blh_slice.sv
rtl/top/blh_lbist.sv
