// Diag testbench interface

interface blh_diag_if
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk
);

  logic por_n;
  logic rst_n;
  blh_record_msg_t record;
  logic record_credit;
  blh_slice_status_t status[NUM_PARTITIONS];
  logic [NUM_PARTITIONS-1:0] rerun_grant;
  blh_run_end_t sched_end;
  logic [NUM_PARTITIONS-1:0] report_pending;
  logic [NUM_PARTITIONS-1:0] sm_done;
  logic [NUM_PARTITIONS-1:0][3:0] sm_result;
  logic fault_valid;
  logic fault_ready;
  logic [PART_W-1:0] fault_partition;
  logic [3:0] fault_code;
  logic [3:0] fault_interval;
  logic irq;
  blh_log_status_t log;
  logic log_pop;
  blh_irq_t irq_status;
  blh_irq_t irq_clear;
  blh_irq_t irq_enable;
  blh_part_result_t [NUM_PARTITIONS-1:0] result;

endinterface
