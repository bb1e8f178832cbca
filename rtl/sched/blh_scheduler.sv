// Run scheduler

module blh_scheduler
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic              [NUM_PARTITIONS-1:0] sm_test_req,
    input  logic              [NUM_PARTITIONS-1:0] sm_abort,
    input  blh_sched_cfg_t                         access_sched_cfg,
    input  blh_sw_cmd_t                            access_sched_cmd,
    output blh_snap_req_t                          sched_access_snap_req,
    input  logic                                   access_sched_snap_ready,
    input  blh_snap_rsp_t                          access_sched_snap_rsp,
    output blh_slice_ctrl_t   [NUM_PARTITIONS-1:0] sched_fabric_ctrl,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_sched_status,
    output blh_run_end_t                           sched_diag_end,
    input  logic              [NUM_PARTITIONS-1:0] diag_sched_report_pending,
    output blh_sched_status_t                      sched_access_status
);

  localparam int unsigned P = NUM_PARTITIONS;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned KEY_W = CLASS_W + PRIO_W + 1;
  localparam int unsigned HOLD_COUNT_W = 32;

  // Status sent back after a hold change is trusted only once it can carry
  // the slice's answer: down and up through the fabric plus the central copy.
  localparam int unsigned SETTLE_CYCLES = 2 * FABRIC_STAGES + 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  localparam logic [CLASS_W-1:0] CLASS_SM = 2'd0;
  localparam logic [CLASS_W-1:0] CLASS_SW = 2'd1;
  localparam logic [CLASS_W-1:0] CLASS_TIMER = 2'd2;

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_REQUEST,
    SNAP_WAIT,
    SNAP_FINISH
  } snap_state_e;

  // Registered request inputs
  logic [P-1:0] sm_request_q;
  logic [P-1:0] sm_abort_q;

  // Timer
  logic [31:0] timer_period_q;
  logic [31:0] timer_count_q;
  logic timer_fire;

  // Request merge
  logic [P-1:0] request_any;
  logic [P-1:0][CLASS_W-1:0] request_class;
  logic [P-1:0] abort_now;
  logic [P-1:0] request_accept;

  // Per-partition state
  logic [P-1:0] pending_q;
  logic [P-1:0][CLASS_W-1:0] pending_class_q;
  logic [P-1:0] cancel_q;
  logic [P-1:0] rerequest_q;
  logic [P-1:0][CLASS_W-1:0] rerequest_class_q;
  logic [P-1:0] admitted_q;
  logic [P-1:0] started_q;
  logic [P-1:0] counted_q;
  logic [P-1:0] held_q;
  logic [P-1:0] aborting_q;
  logic [P-1:0] release_q;
  logic [P-1:0][COST_W-1:0] cost_q;
  logic [P-1:0][CLASS_W-1:0] run_class_q;
  logic [P-1:0][HOLD_COUNT_W-1:0] hold_count_q;
  logic [P-1:0] hold_expired_q;
  logic [P-1:0][SETTLE_W-1:0] hold_settle_q;
  logic [P-1:0] over_budget_q;
  logic [P-1:0] recover_wait_q;

  // Run end slots toward Diag
  logic [P-1:0] end_request_q;
  logic [P-1:0][3:0] end_result_q;
  logic [P-1:0] end_admitted_q;
  logic [P-1:0] end_busy;
  logic [P-1:0] end_grant;
  blh_run_end_t end_out_q;

  // Slice events
  logic [P-1:0] slice_done;
  logic [P-1:0] run_end;

  // Snapshot
  snap_state_e snap_state_q;
  logic [PART_W-1:0] snap_part_q;
  logic snap_abort_q;
  blh_snap_status_e snap_status_q;
  logic [P-1:0] snap_onehot;
  logic snap_abort_now;
  logic snap_good;
  logic snap_budget_end;
  logic snap_start;
  logic snap_fail;
  logic [3:0] snap_fail_result;

  // Budget sums
  logic [BUDGET_W-1:0] counted_sum_q;
  logic [BUDGET_W-1:0] unheld_sum_q;
  logic [BUDGET_W-1:0] enforced_q;
  logic [BUDGET_W-1:0] headroom_q;
  logic [P-1:0] fits_q;
  logic [1:0] unsafe_history_q;
  logic unsafe_now;
  logic config_unsafe;
  logic [P-1:0][COST_W-1:0] cost_cfg_q;
  logic [P-1:0][COST_W-1:0] cost_effective;

  // Admission and resume selection
  logic [P-1:0] admit_eligible;
  logic [P-1:0] resume_eligible;
  logic [P-1:0] candidate;
  logic [P-1:0] candidate_fit;
  logic [P-1:0][KEY_W-1:0] candidate_key;
  logic pick_valid_q;
  logic [P-1:0] pick_q;
  logic pick_still_valid;
  logic pick_fits;
  logic pick_is_resume;
  logic pick_counted;
  logic commit_blocked;
  logic commit;
  logic [P-1:0] admit_go;
  logic [P-1:0] resume_go;
  logic [COST_W-1:0] pick_cost;

  // Holds
  logic [P-1:0] hold_eligible;
  logic [P-1:0][KEY_W-1:0] hold_key;
  logic hold_pick_valid_q;
  logic [P-1:0] hold_pick_q;
  logic [1:0] commit_history_q;
  logic [1:0] release_history_q;
  logic hold_blocked;
  logic hold_issue;
  logic [P-1:0] hold_go;
  logic [COST_W-1:0] hold_cost;

  // Releases
  logic [P-1:0] release_grant;
  logic release_issue;
  logic [COST_W-1:0] release_cost;
  logic release_unheld;

  // Slice controls
  logic [P-1:0] start_q;
  logic [P-1:0] abort_run_q;
  logic [P-1:0] abort_budget_q;
  logic [P-1:0] recover_q;
  logic [P-1:0] user_abort_go;
  logic [P-1:0] budget_abort_go;
  logic [P-1:0] recover_go;
  logic [P-1:0] cancel_go;
  logic [P-1:0] refuse_go;
  logic [P-1:0] snap_end_go;

  blh_sched_status_t status_q;

  // Register the safety-manager inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_request_q <= '0;
      sm_abort_q   <= '0;
    end else begin
      sm_request_q <= sm_test_req;
      sm_abort_q   <= sm_abort;
    end
  end

  // Count down the periodic timer, restarting on a new period
  assign timer_fire = (timer_period_q != '0) && (timer_count_q == 32'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_period_q <= '0;
      timer_count_q  <= '0;
    end else begin
      timer_period_q <= access_sched_cfg.timer_period;
      if (access_sched_cfg.timer_period != timer_period_q) begin
        timer_count_q <= access_sched_cfg.timer_period;
      end else if (timer_fire) begin
        timer_count_q <= timer_period_q;
      end else if (timer_count_q != '0) begin
        timer_count_q <= timer_count_q - 32'd1;
      end
    end
  end

  // Merge request sources per partition
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic software;
      logic periodic;
      software = access_sched_cmd.start[p] || (access_sched_cmd.keyon && access_sched_cfg.keyon_mask[p]);
      periodic = timer_fire && access_sched_cfg.periodic_mask[p];
      request_any[p] = sm_request_q[p] || software || periodic;
      if (sm_request_q[p]) begin
        request_class[p] = CLASS_SM;
      end else if (software) begin
        request_class[p] = CLASS_SW;
      end else begin
        request_class[p] = CLASS_TIMER;
      end
      abort_now[p] = sm_abort_q[p] || access_sched_cmd.abort_run[p];
    end
  end

  // Slice run ends and end slot occupancy
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      slice_done[p] = fabric_sched_status[p].done.valid;
      run_end[p] = slice_done[p] && started_q[p];
      end_busy[p] = end_request_q[p] || (end_out_q.valid && (end_out_q.partition == PART_W'(p)));
    end
  end

  // A request is taken unless an abort wins in the same cycle
  assign request_accept = request_any & ~abort_now;

  // Snapshot of one admitted partition at a time
  always_comb begin
    snap_onehot = '0;
    snap_onehot[snap_part_q] = 1'b1;
  end

  assign snap_abort_now = snap_abort_q || abort_now[snap_part_q];
  assign snap_good = (snap_status_q == SNAP_OK) && !snap_abort_now;

  // A run held before its start still starts, and its slice reports stopped
  // before the cost is released. One that must end for budget ends here.
  assign snap_budget_end = held_q[snap_part_q] &&
      ((BUDGET_W'(cost_q[snap_part_q]) > access_sched_cfg.budget) || hold_expired_q[snap_part_q]);

  assign snap_start = (snap_state_q == SNAP_FINISH) && snap_good && !snap_budget_end;

  assign snap_fail = (snap_state_q == SNAP_FINISH) && (!snap_good || snap_budget_end) &&
      !end_busy[snap_part_q];

  always_comb begin
    if (snap_abort_now || (snap_status_q == SNAP_CANCELLED)) begin
      snap_fail_result = RESULT_ABORTED;
    end else if (snap_status_q == SNAP_CRC) begin
      snap_fail_result = RESULT_CRC;
    end else if (snap_status_q == SNAP_CONFIG) begin
      snap_fail_result = RESULT_CONFIG;
    end else begin
      snap_fail_result = RESULT_BUDGET;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_state_q  <= SNAP_IDLE;
      snap_part_q   <= '0;
      snap_abort_q  <= 1'b0;
      snap_status_q <= SNAP_OK;
    end else begin
      case (snap_state_q)
        SNAP_IDLE: begin
          if (admit_go != '0) begin
            snap_state_q <= SNAP_REQUEST;
            snap_abort_q <= 1'b0;
          end
          for (int unsigned p = 0; p < P; p++) begin
            if (admit_go[p]) begin
              snap_part_q <= PART_W'(p);
            end
          end
        end
        SNAP_REQUEST: begin
          snap_abort_q <= snap_abort_now;
          if (access_sched_snap_ready) begin
            snap_state_q <= SNAP_WAIT;
          end
        end
        SNAP_WAIT: begin
          snap_abort_q <= snap_abort_now;
          if (access_sched_snap_rsp.valid && (access_sched_snap_rsp.partition == snap_part_q)) begin
            snap_status_q <= access_sched_snap_rsp.status;
            snap_state_q  <= SNAP_FINISH;
          end
        end
        default: begin
          snap_abort_q <= snap_abort_now;
          if (snap_start || snap_fail) begin
            snap_state_q <= SNAP_IDLE;
          end
        end
      endcase
    end
  end

  assign sched_access_snap_req.valid = (snap_state_q == SNAP_REQUEST);
  assign sched_access_snap_req.partition = snap_part_q;

  // Per-partition end decisions, one per partition and cycle
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      snap_end_go[p] = snap_fail && snap_onehot[p];
      cancel_go[p] = cancel_q[p] && !end_busy[p] && !snap_end_go[p];
      refuse_go[p] = pending_q[p] && !admitted_q[p] && over_budget_q[p] && !cancel_q[p] &&
          !abort_now[p] && !end_busy[p];
    end
  end

  // Ask for budget abort of a held run that cannot come back
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      user_abort_go[p] = abort_now[p] && started_q[p] && !aborting_q[p] && !run_end[p];
      budget_abort_go[p] = held_q[p] && started_q[p] && !aborting_q[p] && !abort_now[p] &&
          !run_end[p] &&
          ((BUDGET_W'(cost_q[p]) > access_sched_cfg.budget) || hold_expired_q[p]);
      recover_go[p] = recover_wait_q[p] && fabric_sched_status[p].faulted &&
          !diag_sched_report_pending[p];
    end
  end

  // Budget sums, enforced budget and admission headroom
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      cost_effective[p] = admitted_q[p] ? cost_q[p] : access_sched_cfg.cost[p];
    end
  end

  // Any change that the fit flags have not seen yet
  assign config_unsafe = (cost_cfg_q != access_sched_cfg.cost) ||
      (access_sched_cfg.budget != enforced_q) || (counted_sum_q > access_sched_cfg.budget);
  assign unsafe_now = commit || config_unsafe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enforced_q <= '1;
      headroom_q <= '0;
      fits_q <= '0;
      unsafe_history_q <= '1;
      cost_cfg_q <= '0;
      over_budget_q <= '0;
    end else begin
      if (counted_sum_q <= access_sched_cfg.budget) begin
        enforced_q <= access_sched_cfg.budget;
      end
      headroom_q <= enforced_q - counted_sum_q;
      for (int unsigned p = 0; p < P; p++) begin
        fits_q[p] <= (BUDGET_W'(cost_effective[p]) <= headroom_q);
        over_budget_q[p] <= (BUDGET_W'(access_sched_cfg.cost[p]) > access_sched_cfg.budget);
      end
      unsafe_history_q <= {unsafe_history_q[0], unsafe_now};
      cost_cfg_q <= access_sched_cfg.cost;
    end
  end

  // Pick the admission or resume candidate
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [CLASS_W-1:0] class_rank;
      admit_eligible[p] = pending_q[p] && !admitted_q[p] && !cancel_q[p] && !over_budget_q[p] &&
          !access_sched_cfg.update_mask[p] && !fabric_sched_status[p].faulted &&
          !fabric_sched_status[p].recovering && !fabric_sched_status[p].guarded &&
          !fabric_sched_status[p].busy && !diag_sched_report_pending[p] && !end_busy[p] &&
          !counted_q[p] && !release_q[p];
      resume_eligible[p] = held_q[p] && admitted_q[p] && !aborting_q[p] && !release_q[p] &&
          !(snap_budget_end && snap_onehot[p]);
      candidate[p] = admit_eligible[p] || resume_eligible[p];
      candidate_fit[p] = fits_q[p] || (resume_eligible[p] && counted_q[p]);
      class_rank = CLASS_TIMER - (resume_eligible[p] ? run_class_q[p] : pending_class_q[p]);
      candidate_key[p] = {class_rank, access_sched_cfg.prio[p], resume_eligible[p]};
    end
  end

  blh_sched_select #(
      .N    (P),
      .KEY_W(KEY_W)
  ) u_admit_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .candidate_valid(candidate),
      .candidate_fit  (candidate_fit),
      .candidate_key  (candidate_key),
      .advance        (commit),
      .pick_valid_q   (pick_valid_q),
      .pick_q         (pick_q)
  );

  // Commit the pick when it is still a candidate and fits. The fit flags are
  // two cycles old, so any budget change in that window blocks the commit.
  // A run end or a release also blocks it, because the partition it frees is
  // missing from a pick made before the release.
  assign pick_still_valid = pick_valid_q && ((pick_q & candidate & ~abort_now) != '0);
  assign pick_is_resume = (pick_q & resume_eligible) != '0;
  assign pick_counted = (pick_q & counted_q) != '0;
  assign pick_fits = ((pick_q & fits_q) != '0) || (pick_is_resume && pick_counted);

  assign commit_blocked = (unsafe_history_q != '0) || config_unsafe ||
      (!pick_is_resume && (snap_state_q != SNAP_IDLE)) || (run_end != '0) || release_issue ||
      (release_history_q != '0);

  assign commit = pick_still_valid && pick_fits && !commit_blocked;
  assign admit_go = commit && !pick_is_resume ? pick_q : '0;
  assign resume_go = commit && pick_is_resume ? pick_q : '0;

  always_comb begin
    pick_cost = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (pick_q[p]) begin
        pick_cost = pick_cost | cost_effective[p];
      end
    end
  end

  // Pick the lowest-priority unheld run to hold
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold_eligible[p] = admitted_q[p] && counted_q[p] && !held_q[p] && !release_q[p];
      hold_key[p] = ~{CLASS_TIMER - run_class_q[p], access_sched_cfg.prio[p], 1'b0};
    end
  end

  blh_sched_select #(
      .N    (P),
      .KEY_W(KEY_W)
  ) u_hold_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .candidate_valid(hold_eligible),
      .candidate_fit  (hold_eligible),
      .candidate_key  (hold_key),
      .advance        (hold_issue),
      .pick_valid_q   (hold_pick_valid_q),
      .pick_q         (hold_pick_q)
  );

  // The hold pick is two cycles old, so it may miss a run admitted or resumed
  // since. Wait those cycles out, and wait while an ended run's cost is still
  // in the unheld sum.
  assign hold_blocked = commit || (commit_history_q != '0) || (run_end != '0) ||
      (snap_end_go != '0) || release_issue || ((counted_q & ~admitted_q) != '0);

  assign hold_issue = hold_pick_valid_q && ((hold_pick_q & hold_eligible & ~abort_now) != '0) &&
      (unheld_sum_q > access_sched_cfg.budget) && !hold_blocked;
  assign hold_go = hold_issue ? hold_pick_q : '0;

  always_comb begin
    hold_cost = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (hold_pick_q[p]) begin
        hold_cost = hold_cost | cost_q[p];
      end
    end
  end

  // Release one counted cost per cycle
  blh_rr_arb #(
      .N(P)
  ) u_release_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(release_q),
      .advance(1'b1),
      .grant  (release_grant)
  );

  assign release_issue = (release_q != '0);

  always_comb begin
    release_cost   = '0;
    release_unheld = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      if (release_grant[p]) begin
        release_cost   = release_cost | cost_q[p];
        release_unheld = release_unheld | !held_q[p];
      end
    end
  end

  // Remember recent commits and releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_history_q  <= '0;
      release_history_q <= '0;
    end else begin
      commit_history_q  <= {commit_history_q[0], commit};
      release_history_q <= {release_history_q[0], release_issue};
    end
  end

  // Keep both running sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_sum_q <= '0;
      unheld_sum_q  <= '0;
    end else begin
      counted_sum_q <= counted_sum_q +
          ((commit && !(pick_is_resume && pick_counted)) ? BUDGET_W'(pick_cost) : '0) -
          (release_issue ? BUDGET_W'(release_cost) : '0);
      unheld_sum_q <= unheld_sum_q + (commit ? BUDGET_W'(pick_cost) : '0) -
          ((release_issue && release_unheld) ? BUDGET_W'(release_cost) :
           hold_issue ? BUDGET_W'(hold_cost) : '0);
    end
  end

  // Update request and run state per partition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_class_q <= '0;
      cancel_q <= '0;
      rerequest_q <= '0;
      rerequest_class_q <= '0;
      admitted_q <= '0;
      started_q <= '0;
      counted_q <= '0;
      held_q <= '0;
      aborting_q <= '0;
      release_q <= '0;
      cost_q <= '0;
      run_class_q <= '0;
      recover_wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        // Pending requests
        if (admit_go[p] || refuse_go[p]) begin
          pending_q[p] <= request_accept[p];
          pending_class_q[p] <= request_class[p];
        end else if (cancel_go[p]) begin
          pending_q[p] <= rerequest_q[p] || request_accept[p];
          if (request_accept[p] && (!rerequest_q[p] ||
                                    (request_class[p] < rerequest_class_q[p]))) begin
            pending_class_q[p] <= request_class[p];
          end else begin
            pending_class_q[p] <= rerequest_class_q[p];
          end
        end else if (request_accept[p]) begin
          pending_q[p] <= 1'b1;
          if (!pending_q[p] || (request_class[p] < pending_class_q[p])) begin
            pending_class_q[p] <= request_class[p];
          end
        end

        // Cancel by abort, keeping requests that come after the abort. A
        // second abort before the first cancel is reported merges into it.
        if (cancel_go[p]) begin
          cancel_q[p] <= 1'b0;
        end else if (abort_now[p] && pending_q[p]) begin
          cancel_q[p] <= 1'b1;
        end

        if (cancel_go[p] || (cancel_q[p] && abort_now[p])) begin
          rerequest_q[p] <= 1'b0;
        end else if (cancel_q[p] && request_accept[p]) begin
          rerequest_q[p] <= 1'b1;
          if (!rerequest_q[p] || (request_class[p] < rerequest_class_q[p])) begin
            rerequest_class_q[p] <= request_class[p];
          end
        end

        // Admission, start and end of a run
        if (admit_go[p]) begin
          admitted_q[p] <= 1'b1;
          cost_q[p] <= cost_effective[p];
          run_class_q[p] <= pending_class_q[p];
        end else if (run_end[p] || snap_end_go[p]) begin
          admitted_q[p] <= 1'b0;
        end

        if (snap_start && snap_onehot[p]) begin
          started_q[p] <= 1'b1;
        end else if (run_end[p]) begin
          started_q[p] <= 1'b0;
        end

        // Counted cost
        if (admit_go[p] || (resume_go[p] && !counted_q[p])) begin
          counted_q[p] <= 1'b1;
        end else if (release_issue && release_grant[p]) begin
          counted_q[p] <= 1'b0;
        end

        // Keep the cost of a run ended at its snapshot until that end has
        // gone to Diag, so that COUNTED never drops ahead of the run end.
        if (release_issue && release_grant[p]) begin
          release_q[p] <= 1'b0;
        end else if (counted_q[p] && (run_end[p] || (end_grant[p] && end_admitted_q[p]) ||
                                      (held_q[p] && started_q[p] && !resume_go[p] &&
                                       fabric_sched_status[p].stopped &&
                                       (hold_settle_q[p] == '0)))) begin
          release_q[p] <= 1'b1;
        end

        // Hold, kept over a pending release so the release knows its sum
        if (hold_go[p]) begin
          held_q[p] <= 1'b1;
        end else if (resume_go[p]) begin
          held_q[p] <= 1'b0;
        end else if (!admitted_q[p] && !counted_q[p]) begin
          held_q[p] <= 1'b0;
        end

        if (user_abort_go[p] || budget_abort_go[p]) begin
          aborting_q[p] <= 1'b1;
        end else if (run_end[p] || admit_go[p]) begin
          aborting_q[p] <= 1'b0;
        end

        // Recover commands wait for the last report to be taken
        if (recover_go[p] || !fabric_sched_status[p].faulted) begin
          recover_wait_q[p] <= 1'b0;
        end else if (access_sched_cmd.recover[p]) begin
          recover_wait_q[p] <= 1'b1;
        end
      end
    end
  end

  // Hold time and status settling per partition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q   <= '0;
      hold_expired_q <= '0;
      hold_settle_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (!held_q[p]) begin
          hold_count_q[p] <= '0;
        end else if (hold_count_q[p] != '1) begin
          hold_count_q[p] <= hold_count_q[p] + 1'b1;
        end
        hold_expired_q[p] <= held_q[p] && (hold_count_q[p] >= access_sched_cfg.hold_limit);
        if (hold_go[p] || resume_go[p]) begin
          hold_settle_q[p] <= SETTLE_W'(SETTLE_CYCLES);
        end else if (hold_settle_q[p] != '0) begin
          hold_settle_q[p] <= hold_settle_q[p] - 1'b1;
        end
      end
    end
  end

  // Fill the end slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_request_q  <= '0;
      end_result_q   <= '0;
      end_admitted_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (snap_end_go[p] || cancel_go[p] || refuse_go[p]) begin
          end_request_q[p]  <= 1'b1;
          end_admitted_q[p] <= snap_end_go[p];
          if (snap_end_go[p]) begin
            end_result_q[p] <= snap_fail_result;
          end else if (cancel_go[p]) begin
            end_result_q[p] <= RESULT_ABORTED;
          end else begin
            end_result_q[p] <= RESULT_BUDGET;
          end
        end else if (end_grant[p]) begin
          end_request_q[p] <= 1'b0;
        end
      end
    end
  end

  // Send one end per cycle to Diag
  blh_rr_arb #(
      .N(P)
  ) u_end_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(end_request_q),
      .advance(1'b1),
      .grant  (end_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_out_q <= '0;
    end else begin
      end_out_q <= '0;
      for (int unsigned p = 0; p < P; p++) begin
        if (end_grant[p]) begin
          end_out_q.valid <= 1'b1;
          end_out_q.partition <= PART_W'(p);
          end_out_q.result <= blh_result_e'(end_result_q[p]);
          end_out_q.admitted <= end_admitted_q[p];
        end
      end
    end
  end

  assign sched_diag_end = end_out_q;

  // Drive the slice controls from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      abort_run_q <= '0;
      abort_budget_q <= '0;
      recover_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        start_q[p] <= snap_start && snap_onehot[p];
        abort_run_q[p] <= user_abort_go[p] || budget_abort_go[p];
        abort_budget_q[p] <= budget_abort_go[p];
        recover_q[p] <= recover_go[p];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      sched_fabric_ctrl[p] = '0;
      sched_fabric_ctrl[p].start = start_q[p];
      sched_fabric_ctrl[p].abort_run = abort_run_q[p];
      sched_fabric_ctrl[p].abort_budget = abort_budget_q[p];
      sched_fabric_ctrl[p].recover = recover_q[p];
      sched_fabric_ctrl[p].hold = held_q[p];
    end
  end

  // Report scheduler state to the register file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q.pending <= pending_q;
      status_q.running <= admitted_q;
      status_q.held <= held_q;
      status_q.counted <= counted_sum_q;
      status_q.enforced <= enforced_q;
    end
  end

  assign sched_access_status = status_q;

endmodule
