// Logic BIST subsystem top level

module blh_lbist
  import blh_pkg::*;
(
    // Clocks and resets
    input  logic                                    clk,
    input  logic                                    por_n,
    input  logic                                    rst_n,
    input  logic                                    phase_ref,

    // APB4 register port
    input  logic                                    PSEL,
    input  logic                                    PENABLE,
    input  logic                                    PWRITE,
    input  logic [                      ADDR_W-1:0] PADDR,
    input  logic [                      DATA_W-1:0] PWDATA,
    input  logic [                             3:0] PSTRB,
    input  logic [                             2:0] PPROT,
    output logic [                      DATA_W-1:0] PRDATA,
    output logic                                    PREADY,
    output logic                                    PSLVERR,

    // TAP
    input  logic                                    tck,
    input  logic                                    tms,
    input  logic                                    tdi,
    output logic                                    tdo,
    output logic                                    tdo_en,
    input  logic                                    trst_n,

    // Safety manager
    input  logic [              NUM_PARTITIONS-1:0] sm_test_req,
    input  logic [              NUM_PARTITIONS-1:0] sm_abort,
    output logic [              NUM_PARTITIONS-1:0] sm_done,
    output logic [              NUM_PARTITIONS-1:0][3:0] sm_result,
    output logic                                    sm_fault_valid,
    input  logic                                    sm_fault_ready,
    output logic [                      PART_W-1:0] sm_fault_partition,
    output logic [                             3:0] sm_fault_code,
    output logic [                  INTERVAL_W-1:0] sm_fault_interval,
    output logic                                    irq,

    // ATE channel groups
    input  logic [                  NUM_GROUPS-1:0] ate_in_valid,
    output logic [                  NUM_GROUPS-1:0] ate_in_ready,
    input  logic [                  NUM_GROUPS-1:0][GROUP_W-1:0] ate_in_data,
    output logic [                  NUM_GROUPS-1:0] ate_out_valid,
    input  logic [                  NUM_GROUPS-1:0] ate_out_ready,
    output logic [                  NUM_GROUPS-1:0][GROUP_W-1:0] ate_out_data,

    // Partitions
    output logic [              NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] part_scan_in,
    input  logic [              NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] part_scan_out,
    output logic [              NUM_PARTITIONS-1:0] part_scan_en,
    output logic [              NUM_PARTITIONS-1:0][NUM_TP-1:0] part_tp_en,
    output logic [              NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] part_cg_en,
    output logic [              NUM_PARTITIONS-1:0] part_clamp,
    output logic [              NUM_PARTITIONS-1:0] part_reset_req,
    input  logic [              NUM_PARTITIONS-1:0] part_reset_done,
    output logic [              NUM_PARTITIONS-1:0] part_quiesce_req,
    input  logic [              NUM_PARTITIONS-1:0] part_quiesce_ack
);

  // Warm reset sequencing
  logic reset_core_rst_n;
  logic reset_core_por_n;
  logic reset_guard_freeze;

  // Access to scheduler
  blh_sched_cfg_t access_sched_cfg;
  blh_sw_cmd_t access_sched_cmd;
  blh_snap_req_t sched_access_snap_req;
  logic access_sched_snap_taken;
  blh_snap_rsp_t access_sched_snap_rsp;
  blh_sched_status_t sched_access_status;

  // Access to fabric
  blh_snap_word_t access_fabric_snap_word;
  blh_glb_cfg_t access_fabric_glb_cfg;
  blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner;
  blh_table_req_t fabric_access_table_req;
  logic access_fabric_table_credit;
  blh_table_rsp_t access_fabric_table_rsp;

  // Diag to Access and scheduler
  blh_log_status_t diag_access_log;
  logic access_diag_log_pop;
  blh_irq_t diag_access_irq;
  blh_irq_t access_diag_irq_clear;
  blh_irq_t access_diag_irq_enable;
  blh_part_result_t [NUM_PARTITIONS-1:0] diag_access_result;
  blh_run_end_t sched_diag_end;
  logic [NUM_PARTITIONS-1:0] diag_sched_report_pending;

  // Central units to fabric
  blh_slice_ctrl_t [NUM_PARTITIONS-1:0] sched_fabric_ctrl;
  logic [NUM_PARTITIONS-1:0] diag_fabric_rerun_grant;
  blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_central_status;
  blh_record_msg_t fabric_diag_record;
  logic diag_fabric_record_credit;

  // Fabric to reach stages
  blh_slice_down_t [NUM_PARTITIONS-1:0] fabric_reach_down;
  blh_slice_up_t [NUM_PARTITIONS-1:0] reach_fabric_up;
  blh_snap_word_t fabric_reach_snap_word;
  blh_glb_cfg_t fabric_reach_glb_cfg;
  logic fabric_reach_phase_ref;

  // Reach stages to slices
  blh_slice_down_t [NUM_PARTITIONS-1:0] reach_slice_down;
  blh_slice_up_t [NUM_PARTITIONS-1:0] slice_reach_up;
  blh_snap_word_t [NUM_PARTITIONS-1:0] reach_slice_snap_word;
  blh_glb_cfg_t [NUM_PARTITIONS-1:0] reach_slice_glb_cfg;
  logic [NUM_PARTITIONS-1:0] reach_slice_phase_ref;
  logic [NUM_PARTITIONS-1:0] reach_slice_guard_freeze;
  logic reach_access_guard_freeze;

  // Warm reset sequencer. The central units take the power-on reset from its
  // synchronizer, and each slice synchronizes its own.
  blh_reset_ctrl #(
      .FREEZE_LEAD (RESET_FREEZE_LEAD),
      .FREEZE_TRAIL(RESET_FREEZE_TRAIL)
  ) u_reset_ctrl (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .core_rst_n  (reset_core_rst_n),
      .core_por_n  (reset_core_por_n),
      .guard_freeze(reset_guard_freeze)
  );

  // Delay the freeze to Access by the slices' reach stages, so Access and
  // every slice guard freeze and thaw in the same cycle
  blh_pipe #(
      .STAGES     (FABRIC_STAGES),
      .data_t     (logic),
      .RESET_VALUE(1'b1)
  ) u_access_freeze_pipe (
      .clk     (clk),
      .rst_n   (reset_core_por_n),
      .pipe_in (reset_guard_freeze),
      .pipe_out(reach_access_guard_freeze)
  );

  // Register access
  blh_access u_access (
      .clk                      (clk),
      .por_n                    (reset_core_por_n),
      .rst_n                    (reset_core_rst_n),
      .guard_freeze             (reach_access_guard_freeze),
      .PSEL                     (PSEL),
      .PENABLE                  (PENABLE),
      .PWRITE                   (PWRITE),
      .PADDR                    (PADDR),
      .PWDATA                   (PWDATA),
      .PSTRB                    (PSTRB),
      .PPROT                    (PPROT),
      .PRDATA                   (PRDATA),
      .PREADY                   (PREADY),
      .PSLVERR                  (PSLVERR),
      .tck                      (tck),
      .tms                      (tms),
      .tdi                      (tdi),
      .tdo                      (tdo),
      .tdo_en                   (tdo_en),
      .trst_n                   (trst_n),
      .access_sched_cfg         (access_sched_cfg),
      .access_sched_cmd         (access_sched_cmd),
      .sched_access_snap_req    (sched_access_snap_req),
      .access_sched_snap_taken  (access_sched_snap_taken),
      .access_sched_snap_rsp    (access_sched_snap_rsp),
      .access_fabric_snap_word  (access_fabric_snap_word),
      .access_fabric_glb_cfg    (access_fabric_glb_cfg),
      .access_fabric_ate_owner  (access_fabric_ate_owner),
      .fabric_access_table_req  (fabric_access_table_req),
      .access_fabric_table_credit(access_fabric_table_credit),
      .access_fabric_table_rsp  (access_fabric_table_rsp),
      .sched_access_status      (sched_access_status),
      .fabric_access_status     (fabric_central_status),
      .diag_access_log          (diag_access_log),
      .access_diag_log_pop      (access_diag_log_pop),
      .diag_access_irq          (diag_access_irq),
      .access_diag_irq_clear    (access_diag_irq_clear),
      .access_diag_irq_enable   (access_diag_irq_enable),
      .diag_access_result       (diag_access_result)
  );

  // Run scheduler
  blh_scheduler u_scheduler (
      .clk                      (clk),
      .rst_n                    (reset_core_rst_n),
      .sm_test_req              (sm_test_req),
      .sm_abort                 (sm_abort),
      .access_sched_cfg         (access_sched_cfg),
      .access_sched_cmd         (access_sched_cmd),
      .sched_access_snap_req    (sched_access_snap_req),
      .access_sched_snap_taken  (access_sched_snap_taken),
      .access_sched_snap_rsp    (access_sched_snap_rsp),
      .sched_fabric_ctrl        (sched_fabric_ctrl),
      .fabric_sched_status      (fabric_central_status),
      .sched_diag_end           (sched_diag_end),
      .diag_sched_report_pending(diag_sched_report_pending),
      .sched_access_status      (sched_access_status)
  );

  // Diagnosis and fail log
  blh_diag u_diag (
      .clk                      (clk),
      .por_n                    (reset_core_por_n),
      .rst_n                    (reset_core_rst_n),
      .fabric_diag_record       (fabric_diag_record),
      .diag_fabric_record_credit(diag_fabric_record_credit),
      .fabric_diag_status       (fabric_central_status),
      .diag_fabric_rerun_grant  (diag_fabric_rerun_grant),
      .sched_diag_end           (sched_diag_end),
      .diag_sched_report_pending(diag_sched_report_pending),
      .sm_done                  (sm_done),
      .sm_result                (sm_result),
      .sm_fault_valid           (sm_fault_valid),
      .sm_fault_ready           (sm_fault_ready),
      .sm_fault_partition       (sm_fault_partition),
      .sm_fault_code            (sm_fault_code),
      .sm_fault_interval        (sm_fault_interval),
      .irq                      (irq),
      .diag_access_log          (diag_access_log),
      .access_diag_log_pop      (access_diag_log_pop),
      .diag_access_irq          (diag_access_irq),
      .access_diag_irq_clear    (access_diag_irq_clear),
      .access_diag_irq_enable   (access_diag_irq_enable),
      .diag_access_result       (diag_access_result)
  );

  // Slice fabric
  blh_fabric u_fabric (
      .clk                      (clk),
      .rst_n                    (reset_core_rst_n),
      .phase_ref                (phase_ref),
      .sched_fabric_ctrl        (sched_fabric_ctrl),
      .diag_fabric_rerun_grant  (diag_fabric_rerun_grant),
      .access_fabric_snap_word  (access_fabric_snap_word),
      .access_fabric_glb_cfg    (access_fabric_glb_cfg),
      .access_fabric_ate_owner  (access_fabric_ate_owner),
      .fabric_access_table_req  (fabric_access_table_req),
      .access_fabric_table_credit(access_fabric_table_credit),
      .access_fabric_table_rsp  (access_fabric_table_rsp),
      .fabric_central_status    (fabric_central_status),
      .fabric_diag_record       (fabric_diag_record),
      .diag_fabric_record_credit(diag_fabric_record_credit),
      .ate_in_valid             (ate_in_valid),
      .ate_in_ready             (ate_in_ready),
      .ate_in_data              (ate_in_data),
      .ate_out_valid            (ate_out_valid),
      .ate_out_ready            (ate_out_ready),
      .ate_out_data             (ate_out_data),
      .fabric_slice_down        (fabric_reach_down),
      .slice_fabric_up          (reach_fabric_up),
      .fabric_slice_snap_word   (fabric_reach_snap_word),
      .fabric_slice_glb_cfg     (fabric_reach_glb_cfg),
      .fabric_slice_phase_ref   (fabric_reach_phase_ref)
  );

  // Reach stages along each slice's route, with the guard freeze beside the
  // fabric's buses
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_reach
    blh_reach_stage u_reach (
        .clk                     (clk),
        .por_n                   (reset_core_por_n),
        .rst_n                   (reset_core_rst_n),
        .fabric_reach_down       (fabric_reach_down[partition]),
        .reach_slice_down        (reach_slice_down[partition]),
        .fabric_reach_snap_word  (fabric_reach_snap_word),
        .reach_slice_snap_word   (reach_slice_snap_word[partition]),
        .fabric_reach_glb_cfg    (fabric_reach_glb_cfg),
        .reach_slice_glb_cfg     (reach_slice_glb_cfg[partition]),
        .fabric_reach_phase_ref  (fabric_reach_phase_ref),
        .reach_slice_phase_ref   (reach_slice_phase_ref[partition]),
        .reset_reach_guard_freeze(reset_guard_freeze),
        .reach_slice_guard_freeze(reach_slice_guard_freeze[partition]),
        .slice_reach_up          (slice_reach_up[partition]),
        .reach_fabric_up         (reach_fabric_up[partition])
    );
  end

  // One slice per partition, each told its index on a tied port
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_slice
    blh_slice u_slice (
        .clk                     (clk),
        .rst_n                   (reset_core_rst_n),
        .por_n                   (por_n),
        .top_slice_part_index    (PART_W'(partition)),
        .reset_slice_guard_freeze(reach_slice_guard_freeze[partition]),
        .fabric_slice_phase_ref  (reach_slice_phase_ref[partition]),
        .fabric_slice_snap_word  (reach_slice_snap_word[partition]),
        .fabric_slice_glb_cfg    (reach_slice_glb_cfg[partition]),
        .fabric_slice_down       (reach_slice_down[partition]),
        .slice_fabric_up         (slice_reach_up[partition]),
        .part_scan_in            (part_scan_in[partition]),
        .part_scan_out           (part_scan_out[partition]),
        .part_scan_en            (part_scan_en[partition]),
        .part_tp_en              (part_tp_en[partition]),
        .part_cg_en              (part_cg_en[partition]),
        .part_clamp              (part_clamp[partition]),
        .part_reset_req          (part_reset_req[partition]),
        .part_reset_done         (part_reset_done[partition]),
        .part_quiesce_req        (part_quiesce_req[partition]),
        .part_quiesce_ack        (part_quiesce_ack[partition])
    );
  end

endmodule
