// Scheduler budget proof

module blh_sched_budget_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::SNAP_IDLE;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic              [NUM_PARTITIONS-1:0] sm_test_req,
    input logic              [NUM_PARTITIONS-1:0] sm_abort,
    input blh_sched_cfg_t                         access_sched_cfg,
    input blh_sw_cmd_t                            access_sched_cmd,
    input logic                                   access_sched_snap_taken,
    input blh_snap_rsp_t                          access_sched_snap_rsp,
    input blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_sched_status,
    input logic              [NUM_PARTITIONS-1:0] diag_sched_report_pending
);

  localparam int unsigned P = NUM_PARTITIONS;
  // Settle window of the scheduler after a hold, used only by the
  // strengthening invariants
  localparam int unsigned SETTLE_CYCLES = CENTRAL_ROUND_TRIP + 2;
  localparam int unsigned SUM_W = BUDGET_W + 4;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned AGE_MAX = 2 ** AGE_W - 1;

  blh_snap_req_t sched_access_snap_req;
  blh_slice_ctrl_t [P-1:0] sched_fabric_ctrl;
  blh_run_end_t sched_diag_end;
  blh_sched_status_t sched_access_status;
  blh_sched_status_t status_q;

  logic snap_valid_q;
  logic [P-1:0][COST_W-1:0] cost_cfg_q;
  logic [P-1:0][COST_W-1:0] cost_cfg_q2;
  logic [P-1:0][COST_W-1:0] admitted_cost_q;
  logic [P-1:0] hold;
  logic [P-1:0] hold_q;
  logic [P-1:0][AGE_W-1:0] hold_age_q;
  logic [P-1:0] stopped_seen_q;
  logic [P-1:0] counted_prev_q;
  logic [SUM_W-1:0] active_sum;
  logic [SUM_W-1:0] counted_recount;
  logic [SUM_W-1:0] unheld_recount;
  logic cover_hold_shifting;
  logic cover_release_held;
  logic cover_end_repriced;

  blh_scheduler u_sched (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sm_test_req              (sm_test_req),
      .sm_abort                 (sm_abort),
      .access_sched_cfg         (access_sched_cfg),
      .access_sched_cmd         (access_sched_cmd),
      .sched_access_snap_req    (sched_access_snap_req),
      .access_sched_snap_taken  (access_sched_snap_taken),
      .access_sched_snap_rsp    (access_sched_snap_rsp),
      .sched_fabric_ctrl        (sched_fabric_ctrl),
      .fabric_sched_status      (fabric_sched_status),
      .sched_diag_end           (sched_diag_end),
      .diag_sched_report_pending(diag_sched_report_pending),
      .sched_access_status      (sched_access_status)
  );

  `include "blh_formal_reset_start.svh"

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold[p] = sched_fabric_ctrl[p].hold;
    end
  end

  // Latch each run's cost when its snapshot is requested, which is the cycle
  // after admission. The admission took the cost through the port register.
  // The status passes the port register of Access, as it does at the top.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      cost_cfg_q <= '0;
      cost_cfg_q2 <= '0;
      admitted_cost_q <= '0;
      hold_q <= '0;
      status_q <= '0;
    end else begin
      snap_valid_q <= sched_access_snap_req.valid;
      cost_cfg_q   <= access_sched_cfg.cost;
      cost_cfg_q2  <= cost_cfg_q;
      if (sched_access_snap_req.valid && !snap_valid_q) begin
        admitted_cost_q[sched_access_snap_req.partition] <=
            cost_cfg_q2[sched_access_snap_req.partition];
      end
      hold_q   <= hold;
      status_q <= sched_access_status;
    end
  end

  // Sum the admitted, unheld runs as the status port shows them
  always_comb begin
    active_sum = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (status_q.running[p] && !hold_q[p]) begin
        active_sum = active_sum + SUM_W'(admitted_cost_q[p]);
      end
    end
  end

  // Budget never exceeded
  always_comb begin
    if (rst_n && started_q) begin
      assert (status_q.counted <= status_q.enforced);
      assert (active_sum <= SUM_W'(status_q.enforced));
    end
  end

  // Recount the per-partition costs
  always_comb begin
    counted_recount = '0;
    unheld_recount  = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (u_sched.counted_q[p]) begin
        counted_recount = counted_recount + SUM_W'(u_sched.cost_q[p]);
        if (!u_sched.held_q[p]) begin
          unheld_recount = unheld_recount + SUM_W'(u_sched.cost_q[p]);
        end
      end
    end
  end

  // Running sums equal the recounts
  always_comb begin
    if (rst_n) begin
      assert (SUM_W'(u_sched.counted_sum_q) == counted_recount);
      assert (SUM_W'(u_sched.unheld_sum_q) == unheld_recount);
      assert (u_sched.counted_sum_q <= u_sched.enforced_q);
    end
  end

  // Trust a stopped report only once the hold has had a round trip to reach
  // the slice and come back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_age_q <= '0;
      stopped_seen_q <= '0;
      counted_prev_q <= '0;
    end else begin
      counted_prev_q <= u_sched.counted_q;
      for (int unsigned p = 0; p < P; p++) begin
        if (!hold[p]) begin
          hold_age_q[p] <= '0;
          stopped_seen_q[p] <= 1'b0;
        end else begin
          if (int'(hold_age_q[p]) < AGE_MAX) begin
            hold_age_q[p] <= hold_age_q[p] + 1'b1;
          end
          if ((int'(hold_age_q[p]) >= FABRIC_ROUND_TRIP) && fabric_sched_status[p].stopped) begin
            stopped_seen_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // Release a run that has not ended only after its slice stopped
  always_comb begin
    if (rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        if (counted_prev_q[p] && !u_sched.counted_q[p] && u_sched.admitted_q[p]) begin
          assert (stopped_seen_q[p]);
        end
      end
    end
  end

  // Check the state that makes the proof inductive
  always_comb begin
    if (rst_n && started_q) begin
      for (int unsigned p = 0; p < P; p++) begin
        if (u_sched.admitted_q[p] && !u_sched.counted_q[p]) begin
          assert (u_sched.held_q[p] && u_sched.started_q[p]);
        end
        if (u_sched.started_q[p]) begin
          assert (u_sched.admitted_q[p]);
        end
        if (u_sched.release_q[p]) begin
          assert (u_sched.counted_q[p]);
        end
        if (u_sched.end_request_q[p] && u_sched.end_admitted_q[p]) begin
          assert (!u_sched.admitted_q[p]);
        end
        if (status_q.running[p]) begin
          assert (admitted_cost_q[p] == u_sched.cost_q[p]);
        end
        if (u_sched.held_q[p] && (u_sched.hold_settle_q[p] == '0)) begin
          assert (int'(hold_age_q[p]) >= SETTLE_CYCLES);
        end
        if (u_sched.held_q[p] && (u_sched.hold_settle_q[p] != '0)) begin
          assert (int'(hold_age_q[p]) + int'(u_sched.hold_settle_q[p]) == SETTLE_CYCLES);
        end
        if (u_sched.release_q[p] && u_sched.admitted_q[p]) begin
          assert (stopped_seen_q[p]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q && (u_sched.snap_state_q != SNAP_IDLE)) begin
      assert (u_sched.admitted_q[u_sched.snap_part_q] && !u_sched.started_q[u_sched.snap_part_q]);
    end
  end

  // See a hold land on a shifting run, its cost come back, and a held and
  // released run end with a new request behind it at a changed cost
  always_comb begin
    cover_hold_shifting = 1'b0;
    cover_release_held  = 1'b0;
    cover_end_repriced  = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      if (hold[p] && !hold_q[p] && u_sched.started_q[p] && !fabric_sched_status[p].stopped) begin
        cover_hold_shifting = 1'b1;
      end
      if (counted_prev_q[p] && !u_sched.counted_q[p] && u_sched.admitted_q[p]) begin
        cover_release_held = 1'b1;
      end
      if (u_sched.run_end[p] && u_sched.held_q[p] && !u_sched.counted_q[p] &&
          u_sched.pending_q[p] && (access_sched_cfg.cost[p] != u_sched.cost_q[p])) begin
        cover_end_repriced = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (cover_hold_shifting);
      cover (cover_release_held);
      cover (cover_end_repriced);
    end
  end

endmodule
