// MISR and pattern sequencer pair

module blh_misr_seq_pair
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                [    PART_W-1:0] cfg_part_index,
    input  logic                                 cfg_ate,
    input  logic                                 cfg_diag_en,
    input  logic                                 cfg_diag_first_only,
    input  logic                [INTERVAL_W-1:0] cfg_num_intervals_m1,
    input  blh_glb_cfg_t                         glb_cfg,
    input  blh_slice_ctrl_t                      ctrl,
    input  blh_table_rsp_t                       down_table_rsp,
    input  blh_comp_lanes_t                      comp_misr_lanes_q1,
    output blh_prefetch_req_t                    pat_up_prefetch,
    output blh_record_msg_t                      pat_up_record,
    input  logic                                 seq_scan_start,
    input  logic                                 seq_scan_abort,
    output logic                                 scan_seq_idle,
    output blh_slice_done_t                      scan_seq_done,
    output logic                                 pat_status_stopped,
    output logic                                 pat_status_rerun_req,
    output logic                                 pat_status_rerun_active,
    output logic                                 pat_status_record_dropped,
    output logic                                 pat_status_record_discard,
    output logic                                 pat_status_ate_active,
    output logic                                 seq_unit_active,
    output logic                                 seq_decomp_active,
    output blh_clk_run_ctrl_t                    seq_clk_ctrl,
    output blh_pat_cmd_msg_t                     seq_clk_cmd,
    input  logic                                 clk_seq_cmd_ready,
    input  blh_clk_run_status_t                  clk_seq_status
);

  logic misr_seq_result_valid;
  blh_sig_result_t misr_seq_result;
  logic misr_seq_golden_take;
  logic [MISR_W-1:0] seq_misr_golden;

  blh_pat_seq pat_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_part_index           (cfg_part_index),
      .cfg_ate                  (cfg_ate),
      .cfg_diag_en              (cfg_diag_en),
      .cfg_diag_first_only      (cfg_diag_first_only),
      .cfg_num_intervals_m1     (cfg_num_intervals_m1),
      .glb_cfg                  (glb_cfg),
      .ctrl                     (ctrl),
      .down_table_rsp           (down_table_rsp),
      .pat_up_prefetch          (pat_up_prefetch),
      .pat_up_record            (pat_up_record),
      .seq_scan_start           (seq_scan_start),
      .seq_scan_abort           (seq_scan_abort),
      .scan_seq_idle            (scan_seq_idle),
      .scan_seq_done            (scan_seq_done),
      .pat_status_stopped       (pat_status_stopped),
      .pat_status_rerun_req     (pat_status_rerun_req),
      .pat_status_rerun_active  (pat_status_rerun_active),
      .pat_status_record_dropped(pat_status_record_dropped),
      .pat_status_record_discard(pat_status_record_discard),
      .pat_status_ate_active    (pat_status_ate_active),
      .seq_unit_active          (seq_unit_active),
      .seq_decomp_active        (seq_decomp_active),
      .seq_clk_ctrl             (seq_clk_ctrl),
      .seq_clk_cmd              (seq_clk_cmd),
      .clk_seq_cmd_ready        (clk_seq_cmd_ready),
      .clk_seq_status           (clk_seq_status),
      .misr_seq_result_valid    (misr_seq_result_valid),
      .misr_seq_result          (misr_seq_result),
      .misr_seq_golden_take     (misr_seq_golden_take),
      .seq_misr_golden          (seq_misr_golden)
  );

  blh_misr misr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_misr_active      (seq_unit_active),
      .comp_misr_lanes_q1   (comp_misr_lanes_q1),
      .seq_misr_golden      (seq_misr_golden),
      .misr_seq_result_valid(misr_seq_result_valid),
      .misr_seq_result      (misr_seq_result),
      .misr_seq_golden_take (misr_seq_golden_take)
  );

endmodule
