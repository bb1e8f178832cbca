// Access unit checker

module blh_access_chk
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic guard_freeze,
    input logic guard_freeze_in,

    // APB4
    input logic                                        PSEL,
    input logic                                        PENABLE,
    input logic                                        PWRITE,
    input logic                         [  ADDR_W-1:0] PADDR,
    input logic                         [  DATA_W-1:0] PWDATA,
    input logic                         [DATA_W/8-1:0] PSTRB,
    input logic                         [  DATA_W-1:0] PRDATA,
    input logic                                        PREADY,
    input logic                                        PSLVERR,
    input logic                                        apb_grant,
    input blh_access_pkg::blh_reg_req_t                apb_req,

    // Snapshot
    input logic                                             snap_busy,
    input logic             [                        15:12] apb_addr,
    input logic             [                        15:12] tap_addr,
    input logic                                             tap_grant,
    input logic                                             shadow_write,
    input blh_snap_req_t                                    sched_access_snap_req,
    input logic                                             snap_idle,
    input blh_snap_req_t                                    snap_req_port,
    input logic                                             snap_taken_port,
    input logic                                             snap_rsp_valid,
    input logic                                             snap_word_valid,
    input blh_table_req_t                                   fabric_access_table_req,
    input logic                                             access_fabric_table_ready,
    input logic                                             table_queue_push,
    input logic                                             table_queue_room,
    input logic             [$clog2(TABLE_REQ_DEPTH+1)-1:0] table_queue_count,
    input logic                                             table_rsp_valid,
    input logic             [                   PART_W-1:0] table_rsp_partition,
    input logic             [               INTERVAL_W-1:0] table_rsp_entry,
    input blh_table_entry_t                                 table_rsp_data,
    input logic                                             active_write,
    input logic             [             TABLE_ADDR_W-1:0] active_addr,
    input blh_table_entry_t                                 active_write_data,
    input logic             [                   PART_W-1:0] snap_word_partition,

    // Window RAM port
    input logic                                     rf_window_enable,
    input logic                                     snap_window_enable,
    input logic                                     window_enable,
    input logic                                     window_write,
    input logic [blh_access_pkg::WINDOW_ADDR_W-1:0] window_addr,
    input logic [                       DATA_W-1:0] window_write_data,
    input logic [                       DATA_W-1:0] window_read_data,
    input logic                                     apb_uses_window,
    input logic                                     tap_uses_window,
    input logic                                     rmw_pending,
    input logic                                     window_port_idle,

    // TAP handshake
    input logic                   tck,
    input logic                   tck_rst_n,
    input logic                   tdo_en,
    input logic                   tap_logic_reset,
    input logic                   bridge_update,
    input logic                   bridge_core_active_tck,
    input logic                   bridge_done,
    input logic                   bridge_error,
    input logic                   bridge_status_core_reset,
    input logic                   bridge_req,
    input logic                   bridge_ack_tck,
    input logic [ADDR_W+DATA_W:0] bridge_request_data,
    input logic                   bridge_req_clk,
    input logic                   bridge_ack,
    input logic                   bridge_read_wait,
    input logic [       DATA_W:0] bridge_response_data
);

  localparam logic [3:0] WINDOW_SPACE = 4'h1;
  localparam int unsigned TABLE_RSP_LATENCY = 2;

  logic power_on_active;
  logic reset_active;
  logic tck_reset_active;
  logic tap_reset_view;
  logic tck_history_q;
  logic apb_window_hit;
  logic tap_window_hit;
  logic apb_merge;
  logic [DATA_W-1:0] apb_strobe_mask;
  logic merge_q;
  logic [DATA_W-1:0] merge_mask_q;
  logic [DATA_W-1:0] merge_data_q;
  logic [blh_access_pkg::WINDOW_ADDR_W-1:0] merge_addr_q;
  logic [DATA_W-1:0] window_copy_q[blh_access_pkg::WINDOW_DEPTH];
  logic [blh_access_pkg::WINDOW_DEPTH-1:0] window_written_q;
  logic window_read_q;
  logic [DATA_W-1:0] window_expected_q;
  logic req_taken_q;
  logic req_granted_q;
  logic snap_owner_valid_q;
  logic [PART_W-1:0] snap_owner_q;
  blh_table_entry_t active_copy_q[TABLE_DEPTH];
  logic [TABLE_DEPTH-1:0] active_written_q;
  logic [TABLE_ADDR_W-1:0] prefetch_addr_q1;
  logic [TABLE_ADDR_W-1:0] prefetch_addr_q2;
  logic prefetch_known_q1;
  logic prefetch_known_q2;
  blh_table_entry_t prefetch_expected_q1;
  blh_table_entry_t prefetch_expected_q2;
  logic apb_landed_q;
  logic window_busy_q;
  logic reset_seen_q;
  logic freeze_seen_q;
  logic window_busy_at_freeze_q;

  // Sample the resets through nets of their own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous resets.
  assign power_on_active = !por_n;
  assign reset_active = !rst_n;
  assign tck_reset_active = !tck_rst_n;

  assign apb_window_hit = apb_addr[15] || apb_addr[15:12] == WINDOW_SPACE;
  assign tap_window_hit = tap_addr[15] || tap_addr[15:12] == WINDOW_SPACE;

  // APB data and error only with PREADY
  apb_data_only_with_ready :
  assert property (@(posedge clk) disable iff (reset_active) !PREADY |-> PRDATA == '0 && !PSLVERR);

  apb_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (reset_active) PREADY |-> PSEL && PENABLE);

  apb_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (power_on_active) !rst_n |-> !PREADY);

  apb_no_grant_in_freeze :
  assert property (@(posedge clk) disable iff (reset_active) guard_freeze |-> !apb_grant);

  // Every access phase follows a setup phase
  apb_setup_before_access :
  assert property (@(posedge clk) disable iff (reset_active) PSEL && PENABLE && !$past(
      PSEL && PENABLE
  ) |-> $past(
      PSEL && !PENABLE
  ));

  // Registered request matches the port through the access phase
  apb_request_only_in_transfer :
  assert property (@(posedge clk) disable iff (reset_active) apb_req.valid |-> PSEL);

  apb_request_matches_port :
  assert property (@(posedge clk) disable iff (reset_active)
      PSEL && PENABLE && apb_req.valid |->
      apb_req.write == PWRITE && apb_req.addr == PADDR && apb_req.wdata == PWDATA &&
      apb_req.strb == PSTRB);

  // One grant per transfer, across warm resets as well
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      apb_landed_q <= 1'b0;
    end else if (apb_grant) begin
      apb_landed_q <= 1'b1;
    end else if (PREADY) begin
      apb_landed_q <= 1'b0;
    end
  end

  apb_transfer_lands_once :
  assert property (@(posedge clk) disable iff (power_on_active) apb_grant |-> !apb_landed_q);

  apb_ready_after_landing :
  assert property (@(posedge clk) disable iff (power_on_active) PREADY |-> apb_landed_q);

  // Fixed waits after the grant, which a warm reset never cuts
  apb_write_one_wait :
  assert property (@(posedge clk) disable iff (power_on_active)
      PSEL && PENABLE && PWRITE && apb_grant |=> PREADY);

  apb_read_two_waits :
  assert property (@(posedge clk) disable iff (power_on_active)
      PSEL && PENABLE && !PWRITE && apb_grant |=> !PREADY ##1 PREADY);

  // Nothing reaches the snapshot's shadow state while it copies
  snapshot_holds_apb :
  assert property (@(posedge clk) disable iff (reset_active)
      snap_busy && apb_grant |-> !apb_window_hit);

  snapshot_holds_tap :
  assert property (@(posedge clk) disable iff (reset_active)
      snap_busy && tap_grant |-> !tap_window_hit);

  snapshot_no_shadow_write :
  assert property (@(posedge clk) disable iff (reset_active) snap_busy |-> !shadow_write);

  snapshot_window_port_own :
  assert property (@(posedge clk) disable iff (reset_active) snap_busy |-> !rf_window_enable);

  // One user of the window port per cycle, the merge ahead of both masters
  window_port_one_user :
  assert property (@(posedge clk) disable iff (reset_active)
      !(rf_window_enable && snap_window_enable));

  window_merge_holds_port :
  assert property (@(posedge clk) disable iff (reset_active)
      rmw_pending |-> window_enable && window_write && !snap_busy &&
      !(apb_grant && apb_uses_window) && !(tap_grant && tap_uses_window));

  window_masters_one_at_a_time :
  assert property (@(posedge clk) disable iff (reset_active)
      !(apb_grant && apb_uses_window && tap_grant && tap_uses_window));

  // A partial-strobe window write reads the word, then writes the merge
  assign apb_merge = apb_grant && apb_req.write && apb_uses_window && apb_req.strb != '1 &&
      window_enable && !window_write;

  always_comb begin
    for (int unsigned lane = 0; lane < DATA_W / 8; lane++) begin
      apb_strobe_mask[8*lane+:8] = {8{apb_req.strb[lane]}};
    end
  end

  window_merge_follows_read :
  assert property (@(posedge clk) disable iff (reset_active) apb_merge |=> rmw_pending);

  window_merge_only_after_read :
  assert property (@(posedge clk) disable iff (reset_active) rmw_pending |-> $past(apb_merge));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= apb_merge;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_merge) begin
      merge_mask_q <= apb_strobe_mask;
      merge_data_q <= apb_req.wdata;
      merge_addr_q <= window_addr;
    end
  end

  window_merge_data :
  assert property (@(posedge clk) disable iff (reset_active)
      merge_q |-> window_addr == merge_addr_q && window_write_data ==
      (((window_read_data & ~merge_mask_q) | (merge_data_q & merge_mask_q)) &
       blh_access_pkg::WINDOW_MASKS[merge_addr_q[blh_access_pkg::WIN_IDX_W-1:0]]));

  // Mirror the window RAM. A word not written since the last reset reads
  // its reset value, whatever the RAM holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_written_q <= '0;
    end else if (window_enable && window_write) begin
      window_written_q[window_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (window_enable && window_write) begin
      window_copy_q[window_addr] <= window_write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_read_q <= 1'b0;
    end else begin
      window_read_q <= window_enable && !window_write;
    end
  end

  always_ff @(posedge clk) begin
    if (window_enable && !window_write) begin
      window_expected_q <= window_written_q[window_addr] ? window_copy_q[window_addr] :
          blh_access_pkg::WINDOW_RESETS[window_addr[blh_access_pkg::WIN_IDX_W-1:0]];
    end
  end

  // Read data holds until the next read, which the merge relies on
  window_read_data_held :
  assert property (@(posedge clk) disable iff (reset_active)
      !$past(window_enable && !window_write) |-> $stable(window_read_data));

  window_read_returns_last_write :
  assert property (@(posedge clk) disable iff (reset_active)
      window_read_q |-> window_read_data == window_expected_q);

  // No new window access from the freeze on, so no write meets the reset
  window_idle_in_freeze :
  assert property (@(posedge clk) disable iff (power_on_active) guard_freeze && $past(
      guard_freeze
  ) |-> !window_enable);

  // Sample the window port, the core reset and the freeze on por_n, because
  // the warm reset clears the port's own flops as it asserts
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      window_busy_q <= 1'b0;
      reset_seen_q <= 1'b1;
      freeze_seen_q <= 1'b1;
      window_busy_at_freeze_q <= 1'b0;
    end else begin
      window_busy_q <= window_enable;
      reset_seen_q  <= reset_active;
      freeze_seen_q <= guard_freeze;
      if (guard_freeze && !freeze_seen_q) begin
        window_busy_at_freeze_q <= window_busy_q;
      end else if (!guard_freeze) begin
        window_busy_at_freeze_q <= 1'b0;
      end
    end
  end

  // No window access in flight as the core reset asserts. A register-file
  // access, the write half of a read-modify-write or a snapshot read in the
  // last cycle before the first edge with rst_n low would be cut.
  window_idle_at_core_reset :
  assert property (@(posedge clk) disable iff (power_on_active)
      reset_active && !reset_seen_q |-> !window_busy_q);

  // A snapshot starts only on an idle port, and a waiting access goes first
  snapshot_starts_on_idle_port :
  assert property (@(posedge clk) disable iff (reset_active)
      snap_idle && sched_access_snap_req.valid |-> window_port_idle);

  snapshot_lets_waiting_apb_in :
  assert property (@(posedge clk) disable iff (reset_active) $fell(
      snap_busy
  ) && apb_req.valid && !guard_freeze |-> apb_grant);

  // Snapshot stream order
  snapshot_response_after_words :
  assert property (@(posedge clk) disable iff (reset_active) snap_rsp_valid |-> !snap_word_valid);

  snapshot_words_only_while_busy :
  assert property (@(posedge clk) disable iff (reset_active) snap_word_valid |-> $past(snap_busy));

  // The scheduler holds a request until it has seen it taken, which its port
  // register shows a cycle after Access
  snapshot_request_held :
  assume property (@(posedge clk) disable iff (reset_active)
      snap_req_port.valid && !snap_taken_port && !$past(
      snap_taken_port
  ) |=> snap_req_port.valid && $stable(
      snap_req_port.partition
  ));

  // The fabric sends table requests only with a credit
  table_queue_never_full :
  assert property (@(posedge clk) disable iff (reset_active) table_queue_push |-> table_queue_room);

  // Record the partition whose snapshot the scheduler asked for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_owner_valid_q <= 1'b0;
      snap_owner_q <= '0;
    end else if (sched_access_snap_req.valid && snap_idle) begin
      snap_owner_valid_q <= 1'b1;
      snap_owner_q <= sched_access_snap_req.partition;
    end else if (snap_rsp_valid) begin
      snap_owner_valid_q <= 1'b0;
    end
  end

  // Active table and run words change only through that partition's snapshot
  active_write_own_snapshot :
  assert property (@(posedge clk) disable iff (reset_active)
      active_write |-> snap_busy && snap_owner_valid_q &&
      active_addr[TABLE_ADDR_W-1-:PART_W] == snap_owner_q);

  run_word_own_snapshot :
  assert property (@(posedge clk) disable iff (reset_active)
      snap_word_valid |-> snap_busy && snap_owner_valid_q && snap_word_partition == snap_owner_q);

  // Mirror the active table writes. The table RAM keeps its contents over a
  // warm reset, so the mirror is cleared by the power-on reset only.
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      active_written_q <= '0;
    end else if (active_write) begin
      active_written_q[active_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (active_write) begin
      active_copy_q[active_addr] <= active_write_data;
    end
  end

  // Carry the mirrored entry beside each prefetch read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_known_q1 <= 1'b0;
      prefetch_known_q2 <= 1'b0;
    end else begin
      prefetch_known_q1 <= fabric_access_table_req.valid && access_fabric_table_ready &&
          active_written_q[{fabric_access_table_req.partition, fabric_access_table_req.entry}];
      prefetch_known_q2 <= prefetch_known_q1;
    end
  end

  always_ff @(posedge clk) begin
    prefetch_addr_q1 <= {fabric_access_table_req.partition, fabric_access_table_req.entry};
    prefetch_expected_q1 <= active_copy_q[{
      fabric_access_table_req.partition, fabric_access_table_req.entry
    }];
    prefetch_addr_q2 <= prefetch_addr_q1;
    prefetch_expected_q2 <= prefetch_expected_q1;
  end

  prefetch_returns_snapshot_data :
  assert property (@(posedge clk) disable iff (reset_active)
      table_rsp_valid && prefetch_known_q2 |->
      {table_rsp_partition, table_rsp_entry} == prefetch_addr_q2 &&
      table_rsp_data == prefetch_expected_q2);

  // Prefetch replies at a fixed latency
  table_reply_latency :
  assert property (@(posedge clk) disable iff (reset_active)
      fabric_access_table_req.valid && access_fabric_table_ready |->
      ##TABLE_RSP_LATENCY table_rsp_valid &&
      table_rsp_partition == $past(
      fabric_access_table_req.partition, TABLE_RSP_LATENCY
  ) && table_rsp_entry == $past(
      fabric_access_table_req.entry, TABLE_RSP_LATENCY
  ));

  table_request_held :
  assume property (@(posedge clk) disable iff (reset_active)
      fabric_access_table_req.valid && !access_fabric_table_ready |=>
      fabric_access_table_req.valid && $stable(
      fabric_access_table_req.partition
  ) && $stable(
      fabric_access_table_req.entry
  ));

  // Mark the tck edges that follow another edge of the same TCK reset period.
  // tck may stop over a reset, so a check that looks back from the first edge
  // after it would compare with a sample taken before the reset.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tck_history_q <= 1'b0;
    end else begin
      tck_history_q <= 1'b1;
    end
  end

  // Four-phase rules on the TCK side
  bridge_req_rises_after_idle :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $rose(
      bridge_req
  ) |-> !$past(
      bridge_ack_tck
  ));

  bridge_req_held_until_ack :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $past(
      bridge_req && !bridge_ack_tck
  ) |-> bridge_req);

  bridge_req_falls_on_ack :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $fell(
      bridge_req
  ) |-> $past(
      bridge_ack_tck
  ));

  bridge_request_data_stable :
  assert property (@(posedge tck) disable iff (tck_reset_active)
      tck_history_q && bridge_req && $past(
      bridge_req
  ) |-> $stable(
      bridge_request_data
  ));

  // Refuse an update at once while the core is in reset
  bridge_refused_in_core_reset :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $past(
      bridge_update && !bridge_core_active_tck
  ) |-> !bridge_req && bridge_done && bridge_error);

  bridge_no_start_in_core_reset :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $rose(
      bridge_req
  ) |-> $past(
      bridge_core_active_tck
  ));

  // A refused or failed access keeps done and error until the next start
  bridge_error_held :
  assert property (@(posedge tck) disable iff (tck_reset_active) tck_history_q && $past(
      bridge_done && bridge_error && !(bridge_update && bridge_core_active_tck)
  ) |-> bridge_done && bridge_error);

  // Core in reset follows the TCK view of the core, whatever the last access
  bridge_status_core_reset_live :
  assert property (@(posedge tck) disable iff (tck_reset_active)
      bridge_status_core_reset == !bridge_core_active_tck);

  // Start the reset checks below at a seen assertion and hold them through it.
  // A reset that is low from time zero has no edge in simulation, so the
  // flops it clears keep their random initial values until their clock runs.
  assign tap_reset_view = tck_reset_active && tap_logic_reset && !tdo_en;

  // The freeze register leaves the power-on reset with its input still at
  // the reset value, so it stays frozen through the release
  freeze_held_over_por_release :
  assert property (@(posedge clk) $fell(power_on_active) |-> guard_freeze_in && guard_freeze);

  // Core reset reaches the TAP view without a synchronizer delay
  bridge_core_reset_seen :
  assert property (@(posedge clk) disable iff (power_on_active) $rose(
      reset_active
  ) |-> !bridge_core_active_tck);

  bridge_core_reset_held :
  assert property (@(posedge clk) disable iff (power_on_active) reset_active && $past(
      reset_active && !bridge_core_active_tck
  ) |-> !bridge_core_active_tck);

  // Power-on reset holds the TAP in Test-Logic-Reset
  tap_reset_by_por :
  assert property (@(posedge clk) $rose(power_on_active) |-> tap_reset_view);

  tap_reset_held_by_por :
  assert property (@(posedge clk) power_on_active && $past(
      power_on_active && tap_reset_view
  ) |-> tap_reset_view);

  // Remember a request the core has taken until its acknowledge
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      req_taken_q <= 1'b0;
    end else if (bridge_ack) begin
      req_taken_q <= 1'b0;
    end else if (bridge_req_clk) begin
      req_taken_q <= 1'b1;
    end
  end

  // Four-phase rules on the core side
  bridge_ack_rises_on_req :
  assert property (@(posedge clk) disable iff (reset_active) $rose(
      bridge_ack
  ) |-> $past(
      req_taken_q
  ) || $past(
      bridge_req_clk
  ));

  bridge_ack_held_while_req :
  assert property (@(posedge clk) disable iff (reset_active)
      bridge_ack && bridge_req_clk |=> bridge_ack);

  bridge_ack_falls_after_req :
  assert property (@(posedge clk) disable iff (reset_active) $fell(
      bridge_ack
  ) |-> !$past(
      bridge_req_clk
  ));

  bridge_response_data_stable :
  assert property (@(posedge clk) disable iff (reset_active) bridge_ack && $past(
      bridge_ack
  ) |-> $stable(
      bridge_response_data
  ));

  // Grant a TAP request at most once, until TCK has dropped it and the core
  // has dropped its acknowledge
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      req_granted_q <= 1'b0;
    end else if (tap_grant) begin
      req_granted_q <= 1'b1;
    end else if (!bridge_req && !bridge_ack) begin
      req_granted_q <= 1'b0;
    end
  end

  bridge_access_once :
  assert property (@(posedge clk) disable iff (power_on_active) tap_grant |-> !req_granted_q);

  // A granted TAP read returns before the internal reset can clear the read
  // pipeline, because the reset asserts two cycles after the guard freezes
  bridge_read_done_before_reset :
  assert property (@(posedge clk) disable iff (power_on_active) reset_active |-> !bridge_read_wait);

  // Cases worth seeing
  apb_held_by_snapshot :
  cover property (@(posedge clk) disable iff (reset_active)
      snap_busy && PSEL && PENABLE && apb_window_hit);

  prefetch_waits_on_snapshot :
  cover property (@(posedge clk) disable iff (reset_active)
      fabric_access_table_req.valid && !access_fabric_table_ready);

  table_requests_queued :
  cover property (@(posedge clk) disable iff (reset_active) table_queue_count > 1);

  same_cycle_writes :
  cover property (@(posedge clk) disable iff (reset_active) apb_grant && tap_grant);

  tap_waits_on_merge :
  cover property (@(posedge clk) disable iff (reset_active)
      rmw_pending && bridge_req_clk && tap_uses_window);

  window_merge_in_freeze :
  cover property (@(posedge clk) disable iff (reset_active) rmw_pending && guard_freeze);

  core_reset_after_late_window_access :
  cover property (@(posedge clk) disable iff (power_on_active)
      reset_active && !reset_seen_q && window_busy_at_freeze_q);

endmodule

bind blh_access blh_access_chk access_chk (
    .clk                      (clk),
    .por_n                    (por_n),
    .rst_n                    (rst_n),
    .guard_freeze             (guard_freeze_q),
    .guard_freeze_in          (guard_freeze),
    .PSEL                     (PSEL),
    .PENABLE                  (PENABLE),
    .PWRITE                   (PWRITE),
    .PADDR                    (PADDR),
    .PWDATA                   (PWDATA),
    .PSTRB                    (PSTRB),
    .PRDATA                   (PRDATA),
    .PREADY                   (PREADY),
    .PSLVERR                  (PSLVERR),
    .apb_grant                (apb_grant),
    .apb_req                  (apb_req),
    .snap_busy                (snap_busy),
    .apb_addr                 (apb_req.addr[15:12]),
    .tap_addr                 (tap_req.addr[15:12]),
    .tap_grant                (tap_grant),
    .shadow_write             (rf_table_enable && rf_table_write),
    .sched_access_snap_req    (sched_access_snap_req_q),
    .snap_idle                (snap_ready),
    .snap_req_port            (sched_access_snap_req),
    .snap_taken_port          (access_sched_snap_taken),
    .snap_rsp_valid           (access_sched_snap_rsp.valid),
    .snap_word_valid          (access_fabric_snap_word.valid),
    .fabric_access_table_req  (table_req),
    .access_fabric_table_ready(table_ready),
    .table_queue_push         (fabric_access_table_req_q.valid),
    .table_queue_room         (table_queue_room),
    .table_queue_count        (table_queue_count),
    .table_rsp_valid          (access_fabric_table_rsp.valid),
    .table_rsp_partition      (access_fabric_table_rsp.partition),
    .table_rsp_entry          (access_fabric_table_rsp.entry),
    .table_rsp_data           (access_fabric_table_rsp.data),
    .active_write             (u_snapshot.active_write),
    .active_addr              (u_snapshot.active_addr),
    .active_write_data        (u_snapshot.copy_data_q2),
    .snap_word_partition      (access_fabric_snap_word.partition),
    .rf_window_enable         (rf_window_enable),
    .snap_window_enable       (snap_window_enable),
    .window_enable            (u_window_ram.ram_enable),
    .window_write             (u_window_ram.ram_write),
    .window_addr              ({u_window_ram.ram_partition, u_window_ram.ram_index}),
    .window_write_data        (u_window_ram.ram_stored_data),
    .window_read_data         (window_read_data),
    .apb_uses_window          (u_regfile.apb_uses_window),
    .tap_uses_window          (u_regfile.tap_uses_window),
    .rmw_pending              (u_window_ram.merge_q),
    .window_port_idle         (window_port_idle),
    .tck                      (tck),
    .tck_rst_n                (tck_rst_n),
    .tdo_en                   (tdo_en),
    .tap_logic_reset          (u_tap.state_q == u_tap.TAP_RESET),
    .bridge_update            (u_bridge.update_valid),
    .bridge_core_active_tck   (u_bridge.core_active_tck),
    .bridge_done              (u_bridge.done_q),
    .bridge_error             (u_bridge.error_q),
    .bridge_status_core_reset (u_bridge.regacc_status[2]),
    .bridge_req               (u_bridge.req_q),
    .bridge_ack_tck           (u_bridge.ack_tck),
    .bridge_request_data      ({u_bridge.req_write_q, u_bridge.req_addr_q, u_bridge.req_wdata_q}),
    .bridge_req_clk           (u_bridge.req_clk),
    .bridge_ack               (u_bridge.ack_q),
    .bridge_read_wait         (u_bridge.core_state_q == u_bridge.CORE_READ),
    .bridge_response_data     ({u_bridge.rsp_error_q, u_bridge.rsp_rdata_q})
);
