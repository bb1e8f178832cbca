// Checker binds for the slice

bind blh_slice blh_slice_chk slice_chk (
    .clk                (clk),
    .rst_n              (slice_rst_n),
    .guard_freeze       (guard_freeze_q),
    .phase_ref          (phase_ref_q),
    .out_of_service     (guard_seq_state.flags.out_of_service),
    .part_scan_in       (part_scan_in),
    .part_scan_en       (part_scan_en),
    .part_tp_en         (part_tp_en),
    .part_cg_en         (part_cg_en),
    .part_clamp         (part_clamp),
    .part_reset_req     (part_reset_req),
    .cfg_ratio          (run_cfg.ratio),
    .cfg_chain_len_m1   (run_cfg.chain_len_m1),
    .clk_seq_cg_en      (clk_seq_cg_en),
    .clk_seq_scan_en    (clk_seq_scan_en),
    .seq_unit_active    (seq_unit_active),
    .clk_comp_sample    (clk_comp_strobe.sample),
    .clk_comp_misr_en   (clk_comp_strobe.misr_en),
    .slice_fabric_up    (up_d),
    .fabric_slice_down  (down_q),
    .decomp_fifo_room   (decomp.fifo_push_ready),
    .mask_take          (comp_decomp_mask_take),
    .mask_full          (decomp.mask_full_q),
    .mask_claimed       (decomp.mask_claimed_q),
    .seq_scan_abort     (seq_scan_abort),
    .record_load        (pat_seq.record_load),
    .record_push_ready  (pat_seq.record_push_ready),
    .record_discard     (pat_seq.record_discard),
    .result_valid       (misr_seq_result_valid),
    .record_reserved_any(pat_seq.record_reserved_q != '0),
    .golden_take        (misr_seq_golden_take),
    .golden_valid       (pat_seq.golden_pop_valid),
    .run_write          (run_write),
    .seq_guarded        (seq_status.guarded),
    .seq_recovering     (seq_status.recovering),
    .end_valid          (guard_seq_end.valid),
    .end_kept           (guard_seq_end.valid && (part_guard.end_cut_q || !part_guard.end_sent_q))
);

bind blh_slice blh_slice_reset_chk slice_reset_chk (
    .clk               (clk),
    .slice_por_n       (slice_por_n),
    .slice_rst_n       (slice_rst_n),
    .guard_freeze_q    (guard_freeze_q),
    .seq_guard_end     (seq_guard_end),
    .seq_guard_end_sent(seq_guard_end_sent),
    .guard_seq_end     (guard_seq_end),
    .end_resend        (part_seq.end_resend),
    .seq_state_change  (part_seq.state_change),
    .seq_state_next    (part_seq.state_d),
    .seq_run_start     (part_seq.run_start)
);

bind blh_pat_seq blh_pat_drain_chk pat_drain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drain_ready ((settle_q == SETTLE_W'(SETTLE_CYCLES)) && (results_q == results_expected)
                  && !record_head_valid && (record_reserved_q == '0) && record_credit_q),
    .result_valid(misr_seq_result_valid)
);
