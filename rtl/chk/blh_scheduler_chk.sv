// Scheduler checker

module blh_scheduler_chk
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic              [      BUDGET_W-1:0]               budget,
    input logic              [      BUDGET_W-1:0]               counted_sum_q,
    input logic              [      BUDGET_W-1:0]               unheld_sum_q,
    input logic              [      BUDGET_W-1:0]               enforced_q,
    input logic              [NUM_PARTITIONS-1:0]               counted_q,
    input logic              [NUM_PARTITIONS-1:0]               held_q,
    input logic              [NUM_PARTITIONS-1:0]               admitted_q,
    input logic              [NUM_PARTITIONS-1:0][  COST_W-1:0] cost_q,
    input logic              [NUM_PARTITIONS-1:0]               admit_go,
    input logic              [NUM_PARTITIONS-1:0]               resume_go,
    input logic              [NUM_PARTITIONS-1:0]               hold_go,
    input logic                                                 release_issue,
    input logic              [NUM_PARTITIONS-1:0]               start_q,
    input logic              [NUM_PARTITIONS-1:0]               hold_stop_release,
    input logic              [NUM_PARTITIONS-1:0]               stopped,
    input logic              [NUM_PARTITIONS-1:0]               started_q,
    input logic              [NUM_PARTITIONS-1:0][SETTLE_W-1:0] hold_settle_q,
    input snap_state_e                                          snap_state_q,
    input logic              [        PART_W-1:0]               snap_part_q,
    input logic                                                 status_fresh,
    input logic                                                 snap_req_valid,
    input logic                                                 snap_taken,
    input logic                                                 diag_end_valid,
    input blh_result_e                                          diag_end_result,
    input logic                                                 diag_end_admitted,
    input logic              [        PART_W-1:0]               diag_end_partition,
    input blh_slice_status_t [NUM_PARTITIONS-1:0]               slice_status,
    input logic              [NUM_PARTITIONS-1:0]               report_pending,
    input logic              [NUM_PARTITIONS-1:0]               recover_go,
    input logic                                                 admit_advance,
    input logic                                                 admit_pick_valid,
    input logic                                                 hold_advance,
    input logic                                                 hold_pick_valid
);

  localparam int unsigned P = NUM_PARTITIONS;

  logic reset_active;
  int unsigned counted_recount;
  int unsigned unheld_recount;
  logic decrease_pending;
  int unsigned since_reset;
  logic [NUM_PARTITIONS-1:0] held_seen_q;
  int unsigned hold_age_q[NUM_PARTITIONS];
  int unsigned hold_age[NUM_PARTITIONS];
  int unsigned active_sum;
  logic [NUM_PARTITIONS-1:0] stopped_trusted_q;
  logic [NUM_PARTITIONS-1:0] counted_seen_q;
  logic [NUM_PARTITIONS-1:0] release_while_admitted;
  logic [NUM_PARTITIONS-1:0] fault_end;
  int unsigned since_fault_q[NUM_PARTITIONS];

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;
  assign decrease_pending = (counted_sum_q > budget);

  // Recount the counted costs independently of the running sums
  always_comb begin
    counted_recount = 0;
    unheld_recount  = 0;
    for (int unsigned p = 0; p < P; p++) begin
      if (counted_q[p]) begin
        counted_recount += int'(cost_q[p]);
        if (!held_q[p]) begin
          unheld_recount += int'(cost_q[p]);
        end
      end
    end
  end

  // Sum the costs of admitted runs that are not held
  always_comb begin
    active_sum = 0;
    for (int unsigned p = 0; p < P; p++) begin
      if (admitted_q[p] && !held_q[p]) begin
        active_sum += int'(cost_q[p]);
      end
    end
  end

  // Count cycles since reset release and since each hold change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      held_seen_q <= '0;
      for (int unsigned p = 0; p < P; p++) begin
        hold_age_q[p] <= 0;
      end
    end else begin
      if (since_reset < FABRIC_ROUND_TRIP) begin
        since_reset <= since_reset + 1;
      end
      held_seen_q <= held_q;
      for (int unsigned p = 0; p < P; p++) begin
        if (held_q[p] != held_seen_q[p]) begin
          hold_age_q[p] <= 1;
        end else if (hold_age_q[p] < FABRIC_ROUND_TRIP) begin
          hold_age_q[p] <= hold_age_q[p] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold_age[p] = (held_q[p] != held_seen_q[p]) ? 0 : hold_age_q[p];
    end
  end

  // Remember a stopped report that arrived a round trip after the hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_trusted_q <= '0;
      counted_seen_q <= '0;
    end else begin
      counted_seen_q <= counted_q;
      for (int unsigned p = 0; p < P; p++) begin
        if (!held_q[p] || (held_q[p] != held_seen_q[p])) begin
          stopped_trusted_q[p] <= 1'b0;
        end else if (stopped[p] && (hold_age[p] >= FABRIC_ROUND_TRIP)) begin
          stopped_trusted_q[p] <= 1'b1;
        end
      end
    end
  end

  assign release_while_admitted = counted_seen_q & ~counted_q & admitted_q;

  // Find the run ends that Diag turns into fault reports
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      fault_end[p] = (slice_status[p].done.valid && (slice_status[p].done.result != RESULT_PASS)) ||
          (diag_end_valid && diag_end_admitted && (diag_end_partition == PART_W'(p)));
    end
  end

  // Count cycles since each partition's last fault end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        since_fault_q[p] <= REPORT_LAG;
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (fault_end[p]) begin
          since_fault_q[p] <= 0;
        end else if (since_fault_q[p] < REPORT_LAG) begin
          since_fault_q[p] <= since_fault_q[p] + 1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Budget invariant
  counted_within_enforced :
  assert property (counted_sum_q <= enforced_q);

  counted_sum_matches_recount :
  assert property (int'(counted_sum_q) == counted_recount);

  unheld_sum_matches_recount :
  assert property (int'(unheld_sum_q) == unheld_recount);

  admitted_unheld_within_enforced :
  assert property (active_sum <= int'(enforced_q));

  // Nothing admitted or resumed while a decrease is pending
  no_admission_in_decrease :
  assert property (admit_go != '0 |-> !decrease_pending && (budget >= enforced_q));

  no_resume_in_decrease :
  assert property (resume_go != '0 |-> !decrease_pending && (budget >= enforced_q));

  // The running sums take one commit, hold or release per cycle
  sum_updates_exclusive :
  assert property ($onehot0({(admit_go | resume_go) != '0, hold_go != '0, release_issue}));

  // One admission or resume at a time, only to idle partitions
  single_commit :
  assert property ($onehot0(admit_go | resume_go));

  admit_only_idle :
  assert property ((admit_go & (admitted_q | counted_q)) == '0);

  start_only_admitted :
  assert property ((start_q & ~admitted_q) == '0);

  // A hold goes only to a run that has not ended
  hold_only_admitted :
  assert property (((held_q & ~$past(held_q)) & ~admitted_q) == '0);

  // No admission before slice status has made a round trip after reset
  no_admission_on_stale_status :
  assert property (admit_go != '0 |-> status_fresh && (since_reset >= FABRIC_ROUND_TRIP));

  // A held run's cost leaves the sums only on a stopped report sent after the hold
  for (genvar p = 0; p < P; p++) begin : g_hold_release
    stopped_fresh_at_release :
    assert property (hold_stop_release[p] |-> held_q[p] && (hold_age[p] >= FABRIC_ROUND_TRIP));
  end

  // A held run's cost leaves only after a trusted stopped report
  held_release_after_stopped :
  assert property ((release_while_admitted & ~(held_q & stopped_trusted_q)) == '0);

  // The settle window outlasts the round trip of the hold
  for (genvar p = 0; p < P; p++) begin : g_hold_settle
    settle_covers_round_trip :
    assert property (held_q[p] && (hold_settle_q[p] == '0) |-> hold_age[p] >= FABRIC_ROUND_TRIP);
  end

  // The snapshot belongs to an admitted run that has not started
  snapshot_of_admitted_run :
  assert property (snap_state_q != SNAP_IDLE |->
      admitted_q[snap_part_q] && !started_q[snap_part_q]);

  // Snapshot request held until taken, and follows the request state
  snap_request_held :
  assert property (snap_req_valid && !snap_taken |=> snap_req_valid);

  snap_request_in_state :
  assert property (snap_req_valid == (snap_state_q == SNAP_REQUEST));

  // A recover goes out only once the report of the partition's last fault end
  // has reached Diag, come back and been taken, and never while a kept end
  // has still to come
  for (genvar p = 0; p < P; p++) begin : g_recover
    recover_after_report :
    assert property (recover_go[p] |->
        !fault_end[p] && (since_fault_q[p] >= REPORT_LAG) && !report_pending[p]);

    recover_after_kept_end :
    assert property (recover_go[p] |-> !slice_status[p].guarded);
  end

  // Advance each selector only on a valid pick
  admit_advance_on_valid_pick :
  assert property (admit_advance |-> admit_pick_valid);

  hold_advance_on_valid_pick :
  assert property (hold_advance |-> hold_pick_valid);

  // Corners worth seeing
  decrease_seen :
  cover property (decrease_pending);

  held_run_seen :
  cover property (held_q != '0);

  budget_end_seen :
  cover property (diag_end_valid && (diag_end_result == RESULT_BUDGET));

endmodule

bind blh_scheduler blh_scheduler_chk scheduler_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .budget            (access_sched_cfg_q.budget),
    .counted_sum_q     (counted_sum_q),
    .unheld_sum_q      (unheld_sum_q),
    .enforced_q        (enforced_q),
    .counted_q         (counted_q),
    .held_q            (held_q),
    .admitted_q        (admitted_q),
    .cost_q            (cost_q),
    .admit_go          (admit_go),
    .resume_go         (resume_go),
    .hold_go           (hold_go),
    .release_issue     (release_issue),
    .start_q           (start_q),
    .hold_stop_release (hold_stop_release),
    .stopped           (slice_stopped),
    .started_q         (started_q),
    .hold_settle_q     (hold_settle_q),
    .snap_state_q      (snap_state_q),
    .snap_part_q       (snap_part_q),
    .status_fresh      (status_fresh),
    .snap_req_valid    (sched_access_snap_req.valid),
    .snap_taken        (access_sched_snap_taken_q),
    .diag_end_valid    (sched_diag_end.valid),
    .diag_end_result   (sched_diag_end.result),
    .diag_end_admitted (sched_diag_end.admitted),
    .diag_end_partition(sched_diag_end.partition),
    .slice_status      (fabric_sched_status_q),
    .report_pending    (diag_sched_report_pending_q),
    .recover_go        (recover_go),
    .admit_advance     (u_admit.u_admit_select.advance),
    .admit_pick_valid  (u_admit.u_admit_select.pick_valid_q),
    .hold_advance      (u_budget.u_hold_select.advance),
    .hold_pick_valid   (u_budget.u_hold_select.pick_valid_q)
);
