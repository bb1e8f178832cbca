// Access unit testbench interface

interface access_if;
  import blh_build_pkg::*;
  import blh_pkg::*;

  // Clock side
  logic clk;
  logic por_n;
  logic rst_n;
  logic guard_freeze;

  // APB4
  logic PSEL;
  logic PENABLE;
  logic PWRITE;
  logic [ADDR_W-1:0] PADDR;
  logic [DATA_W-1:0] PWDATA;
  logic [DATA_W/8-1:0] PSTRB;
  logic [2:0] PPROT;
  logic [DATA_W-1:0] PRDATA;
  logic PREADY;
  logic PSLVERR;

  // TAP
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic trst_n;

  // Scheduler side
  blh_sched_cfg_t access_sched_cfg;
  blh_sw_cmd_t access_sched_cmd;
  blh_snap_req_t sched_access_snap_req;
  logic access_sched_snap_taken;
  blh_snap_rsp_t access_sched_snap_rsp;
  blh_sched_status_t sched_access_status;

  // Fabric side
  blh_snap_word_t access_fabric_snap_word;
  blh_glb_cfg_t access_fabric_glb_cfg;
  blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner;
  blh_table_req_t fabric_access_table_req;
  logic access_fabric_table_credit;
  blh_table_rsp_t access_fabric_table_rsp;
  blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_access_status;

  // Diag side
  blh_log_status_t diag_access_log;
  logic access_diag_log_pop;
  blh_irq_t diag_access_irq;
  blh_irq_t access_diag_irq_clear;
  blh_irq_t access_diag_irq_enable;
  blh_part_result_t [NUM_PARTITIONS-1:0] diag_access_result;

  // Probes used only to line up same-cycle cases and count them
  logic probe_req_clk;
  logic probe_req_first;
  logic probe_apb_grant;
  logic probe_tap_grant;
  logic probe_tap_req;
  logic probe_tap_ack;

endinterface
