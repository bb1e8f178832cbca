// Cover point binds

bind blh_part_seq blh_fsm_cov #(
    .WIDTH(4),
    .ID   (0)
) u_part_seq_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q)
);

bind blh_pat_seq blh_fsm_cov #(
    .WIDTH(4),
    .ID   (1)
) u_pat_seq_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q)
);

bind blh_clk_ctrl blh_fsm_cov #(
    .WIDTH(3),
    .ID   (2)
) u_clk_ctrl_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q)
);

bind blh_decomp blh_fsm_cov #(
    .WIDTH(1),
    .ID   (3)
) u_decomp_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(phase_q)
);

bind blh_snapshot blh_fsm_cov #(
    .WIDTH(3),
    .ID   (4)
) u_snapshot_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state_q)
);

bind blh_sched_admit blh_fsm_cov #(
    .WIDTH(2),
    .ID   (5)
) u_scheduler_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(snap_state_q)
);

bind blh_diag blh_fsm_cov #(
    .WIDTH(2),
    .ID   (6)
) u_diag_fsm_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .state(rerun_state_q)
);

bind blh_tap_bridge blh_fsm_cov #(
    .WIDTH(2),
    .ID   (7)
) u_tap_bridge_fsm_cov (
    .clk  (clk),
    .rst_n(por_n),
    .state(core_state_q)
);

bind blh_tap_ctrl blh_fsm_cov #(
    .WIDTH(4),
    .ID   (8)
) u_tap_ctrl_fsm_cov (
    .clk  (tck),
    .rst_n(tck_rst_n),
    .state(state_q)
);

bind blh_reset_ctrl blh_fsm_cov #(
    .WIDTH(3),
    .ID   (9)
) u_reset_ctrl_fsm_cov (
    .clk  (clk),
    .rst_n(por_n),
    .state(state_q)
);

bind blh_slice blh_slice_cov u_slice_cov (
    .clk              (clk),
    .rst_n            (slice_rst_n),
    .ctrl             (fabric_slice_down.ctrl),
    .run_cfg          (run_cfg),
    .run_start        (seq_scan_start),
    .run_done         (scan_seq_done),
    .seq_state        (part_seq.state_q),
    .clk_state        (clk_ctrl.state_q),
    .pat_state        (pat_seq.state_q),
    .capture_pulse    (clk_ctrl.capture_pulse),
    .prpg_step        (clk_prpg_step),
    .prpg_reseed      (clk_prpg_reseed),
    .prpg_weight_en   (clk_prpg_weight_en),
    .prpg_threshold   (clk_prpg_threshold),
    .decomp_active    (seq_decomp_active),
    .decomp_push_ready(decomp.fifo_push_ready),
    .decomp_pop_valid (decomp.fifo_pop_valid)
);
