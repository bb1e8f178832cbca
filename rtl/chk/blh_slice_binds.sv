// Checker binds for the slice

bind blh_slice blh_slice_chk slice_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .guard_freeze     (guard_freeze),
    .phase_ref        (phase_ref),
    .out_of_service   (guard_seq_state.flags.out_of_service),
    .part_scan_in     (part_scan_in),
    .part_scan_en     (part_scan_en),
    .part_tp_en       (part_tp_en),
    .part_cg_en       (part_cg_en),
    .part_clamp       (part_clamp),
    .part_reset_req   (part_reset_req),
    .cfg_ratio        (run_cfg.ratio),
    .cfg_chain_len_m1 (run_cfg.chain_len_m1),
    .clk_seq_cg_en    (clk_seq_cg_en),
    .clk_seq_scan_en  (clk_seq_scan_en),
    .seq_unit_active  (seq_unit_active),
    .clk_comp_sample  (clk_comp_sample),
    .clk_comp_misr_en (clk_comp_misr_en),
    .slice_fabric_up  (slice_fabric_up),
    .fabric_slice_down(fabric_slice_down),
    .decomp_fifo_room (decomp.fifo_push_ready)
);
