// Diag checker

module blh_diag_chk
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                           clk,
    input logic                           por_n,
    input logic                           rst_n,
    input logic                           record_valid,
    input logic                           log_push_ready,
    input logic [$clog2(LOG_DEPTH+1)-1:0] log_count,
    input logic [$clog2(LOG_DEPTH+1)-1:0] fifo_count,
    input logic                           head_valid,
    input logic [     NUM_PARTITIONS-1:0] rerun_grant,
    input logic                           rerun_idle,
    input logic [     NUM_PARTITIONS-1:0] report_new,
    input logic [     NUM_PARTITIONS-1:0] report_valid_q,
    input logic [     NUM_PARTITIONS-1:0] sched_end,
    input logic [     NUM_PARTITIONS-1:0] slice_end,
    input logic [     NUM_PARTITIONS-1:0] defer_q,
    input logic                           fault_valid,
    input logic                           fault_ready,
    input logic [             PART_W-1:0] fault_partition,
    input logic [                    3:0] fault_code,
    input logic [                    3:0] fault_interval,
    input logic [     NUM_PARTITIONS-1:0] record_dropped,
    input logic [                   15:0] dropped_count
);

  localparam int unsigned DROP_MAX = 65535;

  logic power_on_active;
  logic reset_active;
  logic [NUM_PARTITIONS-1:0] report_taken;
  int unsigned drops_seen_q;
  int unsigned drops_lagged_q;
  int unsigned drops_total;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign power_on_active = !por_n;
  assign reset_active = !rst_n;

  // Count the drops independently, saturated as the register is. The
  // register sums the slices in a stage of its own, so it lags by one more.
  assign drops_total = drops_seen_q + int'($countones(record_dropped));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_seen_q   <= 0;
      drops_lagged_q <= 0;
    end else begin
      drops_seen_q   <= (drops_total > DROP_MAX) ? DROP_MAX : drops_total;
      drops_lagged_q <= drops_seen_q;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Fault report held with its fields until taken
  fault_report_held :
  assert property (fault_valid && !fault_ready |=> fault_valid && $stable(
      fault_partition
  ) && $stable(
      fault_code
  ) && $stable(
      fault_interval
  ));

  // One report slot per partition, never overwritten
  report_slot_free :
  assert property ((report_new & report_valid_q) == '0);

  // A slot fills only from a run end and empties only when the safety
  // manager takes its report, so a warm reset keeps it
  always_comb begin
    report_taken = '0;
    report_taken[fault_partition] = fault_valid && fault_ready;
  end

  report_slot_fills_on_end :
  assert property (disable iff (power_on_active) (report_valid_q & ~$past(
      report_valid_q
  )) == $past(
      report_new & ~report_valid_q
  ));

  report_slot_empties_when_taken :
  assert property (disable iff (power_on_active) (~report_valid_q & $past(
      report_valid_q
  )) == $past(
      report_taken & report_valid_q & ~report_new
  ));

  // At most one rerun granted, and only when none is in progress
  rerun_grant_single :
  assert property ($onehot0(rerun_grant));

  rerun_grant_when_idle :
  assert property (rerun_grant != '0 |-> $past(rerun_idle));

  rerun_busy_after_grant :
  assert property (rerun_grant != '0 |-> !rerun_idle);

  // Fail log never overflows, and every record that arrives is taken
  log_within_depth :
  assert property (int'(log_count) <= int'(LOG_DEPTH));

  record_always_taken :
  assert property (record_valid |-> log_push_ready);

  // The count shown to software covers the queue and the head register
  entries_counted :
  assert property (int'(log_count) == int'(fifo_count) + int'(head_valid));

  // A deferred scheduler end is never overtaken
  defer_single :
  assert property ((sched_end & defer_q & slice_end) == '0);

  // Every drop counted exactly once
  drop_counted_once :
  assert property (int'(dropped_count) == drops_lagged_q);

  // Corners worth seeing
  log_full_seen :
  cover property (int'(log_count) == int'(LOG_DEPTH));

  report_stalled_seen :
  cover property (fault_valid && !fault_ready);

  end_collision_seen :
  cover property ((sched_end & slice_end) != '0);

endmodule

bind blh_diag blh_diag_chk diag_chk (
    .clk            (clk),
    .por_n          (por_n),
    .rst_n          (rst_n),
    .record_valid   (fabric_diag_record_q.valid),
    .log_push_ready (log_push_ready || log_direct),
    .log_count      (entries_q),
    .fifo_count     (log_count),
    .head_valid     (head_valid_q),
    .rerun_grant    (diag_fabric_rerun_grant),
    .rerun_idle     (rerun_state_q == RERUN_IDLE),
    .report_new     (report_new_q),
    .report_valid_q (report_valid_q),
    .sched_end      (sched_end),
    .slice_end      (slice_end),
    .defer_q        (defer_q),
    .fault_valid    (sm_fault_valid),
    .fault_ready    (sm_fault_ready),
    .fault_partition(sm_fault_partition),
    .fault_code     (sm_fault_code),
    .fault_interval (sm_fault_interval),
    .record_dropped (record_dropped),
    .dropped_count  (dropped_q)
);
