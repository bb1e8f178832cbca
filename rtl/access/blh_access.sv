// Register access unit

module blh_access
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic guard_freeze,

    // APB4
    input  logic                PSEL,
    input  logic                PENABLE,
    input  logic                PWRITE,
    input  logic [  ADDR_W-1:0] PADDR,
    input  logic [  DATA_W-1:0] PWDATA,
    input  logic [DATA_W/8-1:0] PSTRB,
    input  logic [         2:0] PPROT,
    output logic [  DATA_W-1:0] PRDATA,
    output logic                PREADY,
    output logic                PSLVERR,

    // TAP
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,
    input  logic trst_n,

    // Scheduler
    output blh_sched_cfg_t access_sched_cfg,
    output blh_sw_cmd_t    access_sched_cmd,
    input  blh_snap_req_t  sched_access_snap_req,
    output logic           access_sched_snap_taken,
    output blh_snap_rsp_t  access_sched_snap_rsp,

    // Fabric
    output blh_snap_word_t                  access_fabric_snap_word,
    output blh_glb_cfg_t                    access_fabric_glb_cfg,
    output blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner,
    input  blh_table_req_t                  fabric_access_table_req,
    output logic                            access_fabric_table_credit,
    output blh_table_rsp_t                  access_fabric_table_rsp,

    // Status
    input blh_sched_status_t sched_access_status,
    input blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_access_status,

    // Diag
    input  blh_log_status_t                       diag_access_log,
    output logic                                  access_diag_log_pop,
    input  blh_irq_t                              diag_access_irq,
    output blh_irq_t                              access_diag_irq_clear,
    output blh_irq_t                              access_diag_irq_enable,
    input  blh_part_result_t [NUM_PARTITIONS-1:0] diag_access_result
);

  blh_reg_req_t apb_req;
  blh_reg_decode_t apb_decode;
  logic apb_grant;
  logic apb_write_error;
  blh_reg_req_t tap_req;
  logic tap_grant;
  logic tap_write_error;
  blh_reg_rsp_t read_rsp;

  logic tck_rst_n;
  logic regacc_update;
  logic [REGACC_W-1:0] regacc_shift;
  logic [REGACC_W-1:0] regacc_status;

  logic snap_busy;
  logic [PART_W-1:0] snap_partition;
  logic window_port_idle;

  logic rf_window_enable;
  logic rf_window_write;
  logic [PART_W-1:0] rf_window_partition;
  logic [WIN_IDX_W-1:0] rf_window_index;
  logic [DATA_W-1:0] rf_window_strobe_mask;
  logic [DATA_W-1:0] rf_window_write_data;
  logic window_merge_busy;
  logic snap_window_enable;
  logic [WIN_IDX_W-1:0] snap_window_index;
  logic [DATA_W-1:0] window_read_data;

  logic rf_table_enable;
  logic rf_table_write;
  logic [TABLE_ADDR_W-1:0] rf_table_addr;
  blh_table_entry_t rf_table_write_data;
  logic snap_shadow_enable;
  logic [TABLE_ADDR_W-1:0] snap_shadow_addr;
  logic shadow_enable;
  logic [TABLE_ADDR_W-1:0] shadow_addr;
  blh_table_entry_t shadow_read_data;

  logic unused_prot;

  // Unit port registers
  logic guard_freeze_q;
  blh_snap_req_t sched_access_snap_req_q;
  blh_table_req_t fabric_access_table_req_q;
  blh_sched_status_t sched_access_status_q;
  blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_access_status_q;
  blh_log_status_t diag_access_log_q;
  blh_irq_t diag_access_irq_q;
  blh_part_result_t [NUM_PARTITIONS-1:0] diag_access_result_q;
  logic snap_ready;
  logic snap_taken_q;
  blh_table_req_t table_req;
  logic table_ready;
  logic table_credit_q;
  logic [PART_W+INTERVAL_W-1:0] table_req_head;
  logic table_queue_room;
  logic [$clog2(TABLE_REQ_DEPTH+1)-1:0] table_queue_count;

  // Protection is ignored
  assign unused_prot = ^PPROT;

  // Register the freeze like every slice does, so Access and the slices
  // freeze and thaw in the same cycle. It resets with por_n to frozen,
  // because a warm reset must never clear it.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      guard_freeze_q <= 1'b1;
    end else begin
      guard_freeze_q <= guard_freeze;
    end
  end

  // Register every port from another central unit before any logic. The
  // status stage resets to guarded and recovering like the fabric stages.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_access_snap_req_q <= '0;
      fabric_access_table_req_q <= '0;
      sched_access_status_q <= '0;
      fabric_access_status_q <= {NUM_PARTITIONS{SLICE_STATUS_RESET}};
      diag_access_log_q <= '0;
      diag_access_irq_q <= '0;
      diag_access_result_q <= '0;
    end else begin
      sched_access_snap_req_q <= sched_access_snap_req;
      fabric_access_table_req_q <= fabric_access_table_req;
      sched_access_status_q <= sched_access_status;
      fabric_access_status_q <= fabric_access_status;
      diag_access_log_q <= diag_access_log;
      diag_access_irq_q <= diag_access_irq;
      diag_access_result_q <= diag_access_result;
    end
  end

  // APB port
  blh_apb_slave u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .PSEL           (PSEL),
      .PENABLE        (PENABLE),
      .PWRITE         (PWRITE),
      .PADDR          (PADDR),
      .PWDATA         (PWDATA),
      .PSTRB          (PSTRB),
      .PRDATA         (PRDATA),
      .PREADY         (PREADY),
      .PSLVERR        (PSLVERR),
      .apb_req        (apb_req),
      .apb_decode     (apb_decode),
      .apb_grant      (apb_grant),
      .apb_write_error(apb_write_error),
      .read_rsp       (read_rsp)
  );

  // Combine the TAP resets. por_n arrives through the reset controller's
  // synchronizer on clk, not on tck, because tck is normally stopped at
  // power-up and a synchronizer on tck would hold the TAP in reset over the
  // host's first two edges. The release is then asynchronous to tck, as that
  // of trst_n is in IEEE 1149.1.
  assign tck_rst_n = trst_n && por_n;

  // TAP and its handshake into the core
  blh_tap_ctrl u_tap (
      .tck          (tck),
      .tck_rst_n    (tck_rst_n),
      .tms          (tms),
      .tdi          (tdi),
      .tdo          (tdo),
      .tdo_en       (tdo_en),
      .regacc_update(regacc_update),
      .regacc_shift (regacc_shift),
      .regacc_status(regacc_status)
  );

  blh_tap_bridge u_bridge (
      .tck            (tck),
      .tck_rst_n      (tck_rst_n),
      .regacc_update  (regacc_update),
      .regacc_shift   (regacc_shift),
      .regacc_status  (regacc_status),
      .clk            (clk),
      .por_n          (por_n),
      .rst_n          (rst_n),
      .guard_freeze   (guard_freeze_q),
      .tap_req        (tap_req),
      .tap_grant      (tap_grant),
      .tap_write_error(tap_write_error),
      .read_rsp       (read_rsp)
  );

  // Registers
  blh_regfile u_regfile (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .guard_freeze           (guard_freeze_q),
      .apb_req                (apb_req),
      .apb_decode             (apb_decode),
      .apb_grant              (apb_grant),
      .apb_write_error        (apb_write_error),
      .tap_req                (tap_req),
      .tap_grant              (tap_grant),
      .tap_write_error        (tap_write_error),
      .read_rsp               (read_rsp),
      .snap_busy              (snap_busy),
      .window_port_idle       (window_port_idle),
      .table_enable           (rf_table_enable),
      .table_write            (rf_table_write),
      .table_addr             (rf_table_addr),
      .table_write_data       (rf_table_write_data),
      .table_read_data        (shadow_read_data),
      .window_enable          (rf_window_enable),
      .window_write           (rf_window_write),
      .window_partition       (rf_window_partition),
      .window_index           (rf_window_index),
      .window_strobe_mask     (rf_window_strobe_mask),
      .window_write_data      (rf_window_write_data),
      .window_merge_busy      (window_merge_busy),
      .window_read_data       (window_read_data),
      .access_sched_cfg       (access_sched_cfg),
      .access_sched_cmd       (access_sched_cmd),
      .access_fabric_glb_cfg  (access_fabric_glb_cfg),
      .access_fabric_ate_owner(access_fabric_ate_owner),
      .access_diag_irq_clear  (access_diag_irq_clear),
      .access_diag_irq_enable (access_diag_irq_enable),
      .access_diag_log_pop    (access_diag_log_pop),
      .sched_access_status    (sched_access_status_q),
      .fabric_access_status   (fabric_access_status_q),
      .diag_access_log        (diag_access_log_q),
      .diag_access_irq        (diag_access_irq_q),
      .diag_access_result     (diag_access_result_q)
  );

  // Shadow table, the register ports never use it while a snapshot copies
  assign shadow_enable = rf_table_enable || snap_shadow_enable;
  assign shadow_addr   = snap_shadow_enable ? snap_shadow_addr : rf_table_addr;

  blh_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_ENTRY_W)
  ) u_shadow_ram (
      .clk       (clk),
      .enable    (shadow_enable),
      .write_en  (rf_table_write && !snap_shadow_enable),
      .addr      (shadow_addr),
      .write_data(rf_table_write_data),
      .read_data (shadow_read_data)
  );

  // Shadow windows, shared by the register file and the snapshot engine
  blh_window_ram u_window_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_enable     (rf_window_enable),
      .reg_write      (rf_window_write),
      .reg_partition  (rf_window_partition),
      .reg_index      (rf_window_index),
      .reg_strobe_mask(rf_window_strobe_mask),
      .reg_write_data (rf_window_write_data),
      .merge_busy     (window_merge_busy),
      .snap_enable    (snap_window_enable),
      .snap_partition (snap_partition),
      .snap_index     (snap_window_index),
      .read_data      (window_read_data)
  );

  // Snapshot engine and active table
  blh_snapshot u_snapshot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .guard_freeze             (guard_freeze_q),
      .sched_access_snap_req    (sched_access_snap_req_q),
      .window_port_idle         (window_port_idle),
      .access_sched_snap_ready  (snap_ready),
      .access_sched_snap_rsp    (access_sched_snap_rsp),
      .access_fabric_snap_word  (access_fabric_snap_word),
      .window_enable            (snap_window_enable),
      .window_index             (snap_window_index),
      .window_read_data         (window_read_data),
      .cfg_ate_owner            (access_fabric_ate_owner),
      .snap_busy                (snap_busy),
      .snap_partition           (snap_partition),
      .shadow_enable            (snap_shadow_enable),
      .shadow_addr              (snap_shadow_addr),
      .shadow_read_data         (shadow_read_data),
      .fabric_access_table_req  (table_req),
      .access_fabric_table_ready(table_ready),
      .access_fabric_table_rsp  (access_fabric_table_rsp)
  );

  // Tell the scheduler from a flop that its request was taken. It holds the
  // request until it sees this, which is well inside the shortest snapshot,
  // so the engine never takes one request twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taken_q <= 1'b0;
    end else begin
      snap_taken_q <= sched_access_snap_req_q.valid && snap_ready;
    end
  end

  assign access_sched_snap_taken = snap_taken_q;

  // Queue the table read requests of the fabric, which sends one only with
  // a credit for a free entry, and return a credit as each one is taken
  blh_fifo #(
      .DEPTH (TABLE_REQ_DEPTH),
      .data_t(logic [PART_W+INTERVAL_W-1:0])
  ) u_table_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fabric_access_table_req_q.valid),
      .push_ready(table_queue_room),
      .push_data ({fabric_access_table_req_q.partition, fabric_access_table_req_q.entry}),
      .pop_valid (table_req.valid),
      .pop_ready (table_ready),
      .pop_data  (table_req_head),
      .count     (table_queue_count)
  );

  assign {table_req.partition, table_req.entry} = table_req_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_credit_q <= 1'b0;
    end else begin
      table_credit_q <= table_req.valid && table_ready;
    end
  end

  assign access_fabric_table_credit = table_credit_q;

endmodule
