// Run scheduler

module blh_scheduler
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic              [NUM_PARTITIONS-1:0] sm_test_req,
    input  logic              [NUM_PARTITIONS-1:0] sm_abort,
    input  blh_sched_cfg_t                         access_sched_cfg,
    input  blh_sw_cmd_t                            access_sched_cmd,
    output blh_snap_req_t                          sched_access_snap_req,
    input  logic                                   access_sched_snap_taken,
    input  blh_snap_rsp_t                          access_sched_snap_rsp,
    output blh_slice_ctrl_t   [NUM_PARTITIONS-1:0] sched_fabric_ctrl,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_sched_status,
    output blh_run_end_t                           sched_diag_end,
    input  logic              [NUM_PARTITIONS-1:0] diag_sched_report_pending,
    output blh_sched_status_t                      sched_access_status
);

  localparam int unsigned P = NUM_PARTITIONS;

  // Unit port registers
  blh_sched_cfg_t access_sched_cfg_q;
  blh_sw_cmd_t access_sched_cmd_q;
  logic access_sched_snap_taken_q;
  blh_snap_rsp_t access_sched_snap_rsp_q;
  blh_slice_status_t [P-1:0] fabric_sched_status_q;
  logic [P-1:0] diag_sched_report_pending_q;

  // Requests
  logic [P-1:0] abort_now;
  logic [P-1:0] pending_q;
  logic [P-1:0][CLASS_W-1:0] pending_class_q;
  logic [P-1:0] cancel_q;

  // Per-partition run state
  logic [P-1:0] admitted_q;
  logic [P-1:0] started_q;
  logic [P-1:0] counted_q;
  logic [P-1:0] held_q;
  logic [P-1:0] aborting_q;
  logic [P-1:0] release_q;
  logic [P-1:0][COST_W-1:0] cost_q;
  logic [P-1:0][CLASS_W-1:0] run_class_q;
  logic [P-1:0] recover_wait_q;

  // Run end slots toward Diag
  logic [P-1:0] end_request_q;
  logic [P-1:0][3:0] end_result_q;
  logic [P-1:0] end_admitted_q;
  logic [P-1:0] end_busy;
  logic [P-1:0] end_sent;
  logic [P-1:0] end_reported;
  logic [REPORT_LAG-1:0][P-1:0] end_recent_q;
  logic [P-1:0] report_wait;
  logic [P-1:0] end_blocked;
  logic [P-1:0] end_grant;
  blh_run_end_t end_out_q;

  // Slice events
  logic [P-1:0] slice_done;
  logic [P-1:0] slice_stopped;
  logic [P-1:0] run_end;

  // Admission and snapshot
  logic status_fresh;
  logic commit;
  logic [P-1:0] admit_go;
  logic [P-1:0] resume_go;
  logic pick_is_resume;
  logic pick_counted;
  logic [COST_W-1:0] pick_cost;
  snap_state_e snap_state_q;
  logic [PART_W-1:0] snap_part_q;
  logic [P-1:0] snap_onehot;
  logic snap_start;
  logic snap_fail;
  logic [3:0] snap_fail_result;

  // Budget and holds
  logic [P-1:0][COST_W-1:0] cost_effective;
  logic [P-1:0] fits_q;
  logic [P-1:0] fit_confirmed;
  logic [P-1:0] over_budget_q;
  logic budget_settling;
  logic [BUDGET_W-1:0] counted_sum_q;
  logic [BUDGET_W-1:0] unheld_sum_q;
  logic [BUDGET_W-1:0] enforced_q;
  logic [P-1:0] hold_go;
  logic [P-1:0] hold_expired_q;
  logic [P-1:0] hold_settled;
  logic [P-1:0][SETTLE_W-1:0] hold_settle_q;
  logic [P-1:0] hold_stop_release;
  logic [P-1:0] release_grant;
  logic release_issue;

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

  // Register every port from another central unit before any logic. The
  // status stages reset to guarded and recovering like the fabric stages.
  blh_pipe #(
      .STAGES(UNIT_PORT_STAGES),
      .data_t(blh_sched_cfg_t)
  ) u_cfg_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_sched_cfg),
      .pipe_out(access_sched_cfg_q)
  );

  blh_pipe #(
      .STAGES(UNIT_PORT_STAGES),
      .data_t(blh_sw_cmd_t)
  ) u_cmd_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_sched_cmd),
      .pipe_out(access_sched_cmd_q)
  );

  blh_pipe #(
      .STAGES(UNIT_PORT_STAGES),
      .data_t(logic)
  ) u_snap_taken_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_sched_snap_taken),
      .pipe_out(access_sched_snap_taken_q)
  );

  blh_pipe #(
      .STAGES(UNIT_PORT_STAGES),
      .data_t(blh_snap_rsp_t)
  ) u_snap_rsp_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_sched_snap_rsp),
      .pipe_out(access_sched_snap_rsp_q)
  );

  for (genvar p = 0; p < P; p++) begin : g_status_pipe
    blh_pipe #(
        .STAGES     (UNIT_PORT_STAGES),
        .data_t     (blh_slice_status_t),
        .RESET_VALUE(SLICE_STATUS_RESET)
    ) u_status_pipe (
        .clk     (clk),
        .rst_n   (rst_n),
        .pipe_in (fabric_sched_status[p]),
        .pipe_out(fabric_sched_status_q[p])
    );
  end

  blh_pipe #(
      .STAGES(UNIT_PORT_STAGES),
      .data_t(logic [P-1:0])
  ) u_report_pending_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (diag_sched_report_pending),
      .pipe_out(diag_sched_report_pending_q)
  );

  // Take requests and keep the pending bits
  blh_sched_request u_request (
      .clk              (clk),
      .rst_n            (rst_n),
      .sm_test_req      (sm_test_req),
      .sm_abort         (sm_abort),
      .cfg_timer_period (access_sched_cfg_q.timer_period),
      .cfg_keyon_mask   (access_sched_cfg_q.keyon_mask),
      .cfg_periodic_mask(access_sched_cfg_q.periodic_mask),
      .cmd_start        (access_sched_cmd_q.start),
      .cmd_keyon        (access_sched_cmd_q.keyon),
      .cmd_abort_run    (access_sched_cmd_q.abort_run),
      .admit_go         (admit_go),
      .refuse_go        (refuse_go),
      .cancel_go        (cancel_go),
      .abort_now        (abort_now),
      .pending_q        (pending_q),
      .pending_class_q  (pending_class_q),
      .cancel_q         (cancel_q)
  );

  // Pick, admit or resume, and run the snapshot handshake
  blh_sched_admit u_admit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_budget               (access_sched_cfg_q.budget),
      .cfg_prio                 (access_sched_cfg_q.prio),
      .cfg_update_mask          (access_sched_cfg_q.update_mask),
      .fabric_sched_status      (fabric_sched_status_q),
      .diag_sched_report_pending(diag_sched_report_pending_q),
      .abort_now                (abort_now),
      .pending_q                (pending_q),
      .pending_class_q          (pending_class_q),
      .cancel_q                 (cancel_q),
      .admitted_q               (admitted_q),
      .counted_q                (counted_q),
      .held_q                   (held_q),
      .aborting_q               (aborting_q),
      .release_q                (release_q),
      .cost_q                   (cost_q),
      .run_class_q              (run_class_q),
      .end_busy                 (end_blocked),
      .run_end                  (run_end),
      .cost_effective           (cost_effective),
      .fits_q                   (fits_q),
      .fit_confirmed            (fit_confirmed),
      .over_budget_q            (over_budget_q),
      .hold_expired_q           (hold_expired_q),
      .budget_settling          (budget_settling),
      .status_fresh             (status_fresh),
      .commit                   (commit),
      .admit_go                 (admit_go),
      .resume_go                (resume_go),
      .pick_is_resume           (pick_is_resume),
      .pick_counted             (pick_counted),
      .pick_cost                (pick_cost),
      .sched_access_snap_req    (sched_access_snap_req),
      .access_sched_snap_taken  (access_sched_snap_taken_q),
      .access_sched_snap_rsp    (access_sched_snap_rsp_q),
      .snap_state_q             (snap_state_q),
      .snap_part_q              (snap_part_q),
      .snap_onehot              (snap_onehot),
      .snap_start               (snap_start),
      .snap_fail                (snap_fail),
      .snap_fail_result         (snap_fail_result)
  );

  // Count costs, hold runs and release their costs
  blh_sched_budget u_budget (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_budget     (access_sched_cfg_q.budget),
      .cfg_cost       (access_sched_cfg_q.cost),
      .cfg_prio       (access_sched_cfg_q.prio),
      .cfg_hold_limit (access_sched_cfg_q.hold_limit),
      .admitted_q     (admitted_q),
      .counted_q      (counted_q),
      .held_q         (held_q),
      .release_q      (release_q),
      .cost_q         (cost_q),
      .run_class_q    (run_class_q),
      .abort_now      (abort_now),
      .run_end        (run_end),
      .snap_fail      (snap_fail),
      .commit         (commit),
      .pick_is_resume (pick_is_resume),
      .pick_counted   (pick_counted),
      .pick_cost      (pick_cost),
      .resume_go      (resume_go),
      .cost_effective (cost_effective),
      .fits_q         (fits_q),
      .fit_confirmed  (fit_confirmed),
      .over_budget_q  (over_budget_q),
      .budget_settling(budget_settling),
      .counted_sum_q  (counted_sum_q),
      .unheld_sum_q   (unheld_sum_q),
      .enforced_q     (enforced_q),
      .hold_go        (hold_go),
      .hold_expired_q (hold_expired_q),
      .hold_settled   (hold_settled),
      .hold_settle_q  (hold_settle_q),
      .release_grant  (release_grant),
      .release_issue  (release_issue)
  );

  // Slice run ends and end slot occupancy
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      slice_done[p] = fabric_sched_status_q[p].done.valid;
      slice_stopped[p] = fabric_sched_status_q[p].stopped;
      run_end[p] = slice_done[p] && started_q[p];
      end_sent[p] = end_out_q.valid && (end_out_q.partition == PART_W'(p));
      end_reported[p] = (end_sent[p] && end_out_q.admitted) ||
          (slice_done[p] && (fabric_sched_status_q[p].done.result != RESULT_PASS));
      end_busy[p] = end_request_q[p] || end_sent[p];
      report_wait[p] = 1'b0;
      for (int unsigned stage = 0; stage < REPORT_LAG; stage++) begin
        report_wait[p] = report_wait[p] || end_recent_q[stage][p];
      end
      end_blocked[p] = end_busy[p] || report_wait[p] || end_reported[p];
    end
  end

  // Admit or recover no partition after a run end that Diag reports until
  // that report has come back through both unit ports. A recovery's end and
  // an end kept through a warm reset count too, although no run was started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_recent_q <= '0;
    end else begin
      end_recent_q[0] <= end_reported;
      for (int unsigned stage = 1; stage < REPORT_LAG; stage++) begin
        end_recent_q[stage] <= end_recent_q[stage-1];
      end
    end
  end

  // Per-partition end decisions, one per partition and cycle
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      snap_end_go[p] = snap_fail && snap_onehot[p];
      cancel_go[p] = cancel_q[p] && !end_busy[p] && !snap_end_go[p];
      refuse_go[p] = pending_q[p] && !admitted_q[p] && over_budget_q[p] && !cancel_q[p] &&
          !abort_now[p] && !end_busy[p];
    end
  end

  // Ask for budget abort of a held run that cannot come back. A recover waits
  // while the slice still has to send a run end kept through a warm reset
  // (guarded), and then for that end's report like for any other.
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      user_abort_go[p] = abort_now[p] && started_q[p] && !aborting_q[p] && !run_end[p];
      budget_abort_go[p] = held_q[p] && started_q[p] && !aborting_q[p] && !abort_now[p] &&
          !run_end[p] &&
          ((BUDGET_W'(cost_q[p]) > access_sched_cfg_q.budget) || hold_expired_q[p]);
      recover_go[p] = recover_wait_q[p] && fabric_sched_status_q[p].faulted &&
          !fabric_sched_status_q[p].guarded && !diag_sched_report_pending_q[p] &&
          !end_blocked[p];
    end
  end

  // Release a held run's cost once its slice reports stopped after the settle window
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold_stop_release[p] = held_q[p] && started_q[p] && !resume_go[p] &&
          slice_stopped[p] && hold_settled[p];
    end
  end

  // Update run state per partition
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
                                      hold_stop_release[p])) begin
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
        if (recover_go[p] || !fabric_sched_status_q[p].faulted) begin
          recover_wait_q[p] <= 1'b0;
        end else if (access_sched_cmd_q.recover[p]) begin
          recover_wait_q[p] <= 1'b1;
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

  // Report scheduler state straight from its flops, because Access
  // registers it once more at its own port
  assign sched_access_status = '{
          pending: pending_q,
          running: admitted_q,
          held: held_q,
          counted: counted_sum_q,
          enforced: enforced_q
      };

endmodule
