// Fail record path and diagnostics pair

module blh_record_diag_pair
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        por_n,
    input  logic                                        rst_n,
    input  blh_record_msg_t   [NUM_PARTITIONS-1:0]      slice_fabric_record,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0]      slice_fabric_status,
    output logic              [NUM_PARTITIONS-1:0]      fabric_slice_record_credit,
    output logic              [NUM_PARTITIONS-1:0]      fabric_diag_record_dropped,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0]      fabric_diag_status,
    output logic              [NUM_PARTITIONS-1:0]      diag_fabric_rerun_grant,
    input  blh_run_end_t                                sched_diag_end,
    output logic              [NUM_PARTITIONS-1:0]      diag_sched_report_pending,
    output logic              [NUM_PARTITIONS-1:0]      sm_done,
    output logic              [NUM_PARTITIONS-1:0][3:0] sm_result,
    output logic                                        sm_fault_valid,
    input  logic                                        sm_fault_ready,
    output logic              [        PART_W-1:0]      sm_fault_partition,
    output logic              [               3:0]      sm_fault_code,
    output logic              [               3:0]      sm_fault_interval,
    output logic                                        irq,
    output blh_log_status_t                             diag_access_log,
    input  logic                                        access_diag_log_pop,
    output blh_irq_t                                    diag_access_irq,
    input  blh_irq_t                                    access_diag_irq_clear,
    input  blh_irq_t                                    access_diag_irq_enable,
    output blh_part_result_t  [NUM_PARTITIONS-1:0]      diag_access_result
);

  blh_record_msg_t fabric_diag_record;
  logic diag_fabric_record_credit;

  blh_fabric_record record (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slice_fabric_record       (slice_fabric_record),
      .slice_fabric_status       (slice_fabric_status),
      .fabric_diag_record        (fabric_diag_record),
      .diag_fabric_record_credit (diag_fabric_record_credit),
      .fabric_slice_record_credit(fabric_slice_record_credit),
      .fabric_diag_record_dropped(fabric_diag_record_dropped)
  );

  blh_diag diag (
      .clk                      (clk),
      .por_n                    (por_n),
      .rst_n                    (rst_n),
      .fabric_diag_record       (fabric_diag_record),
      .diag_fabric_record_credit(diag_fabric_record_credit),
      .fabric_diag_status       (fabric_diag_status),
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

endmodule
