// Scheduler testbench interface

interface blh_sched_if
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic [NUM_PARTITIONS-1:0] sm_test_req;
  logic [NUM_PARTITIONS-1:0] sm_abort;
  blh_sched_cfg_t cfg;
  blh_sw_cmd_t cmd;
  blh_snap_req_t snap_req;
  logic snap_taken;
  blh_snap_rsp_t snap_rsp;
  blh_run_end_t diag_end;
  logic [NUM_PARTITIONS-1:0] report_pending;
  blh_sched_status_t status;

  // Slice side of the modelled fabric
  blh_slice_ctrl_t [NUM_PARTITIONS-1:0] slice_ctrl;
  blh_slice_status_t [NUM_PARTITIONS-1:0] slice_status;

  // Central side, for the scoreboard
  blh_slice_ctrl_t [NUM_PARTITIONS-1:0] sched_ctrl;
  blh_slice_status_t [NUM_PARTITIONS-1:0] sched_status;

endinterface
