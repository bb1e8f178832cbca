// Scheduler admission and snapshot handshake

module blh_sched_admit
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic              [      BUDGET_W-1:0]              cfg_budget,
    input  logic              [NUM_PARTITIONS-1:0][ PRIO_W-1:0] cfg_prio,
    input  logic              [NUM_PARTITIONS-1:0]              cfg_update_mask,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0]              fabric_sched_status,
    input  logic              [NUM_PARTITIONS-1:0]              diag_sched_report_pending,
    input  logic              [NUM_PARTITIONS-1:0]              abort_now,
    input  logic              [NUM_PARTITIONS-1:0]              pending_q,
    input  logic              [NUM_PARTITIONS-1:0][CLASS_W-1:0] pending_class_q,
    input  logic              [NUM_PARTITIONS-1:0]              cancel_q,
    input  logic              [NUM_PARTITIONS-1:0]              admitted_q,
    input  logic              [NUM_PARTITIONS-1:0]              counted_q,
    input  logic              [NUM_PARTITIONS-1:0]              held_q,
    input  logic              [NUM_PARTITIONS-1:0]              aborting_q,
    input  logic              [NUM_PARTITIONS-1:0]              release_q,
    input  logic              [NUM_PARTITIONS-1:0][ COST_W-1:0] cost_q,
    input  logic              [NUM_PARTITIONS-1:0][CLASS_W-1:0] run_class_q,
    input  logic              [NUM_PARTITIONS-1:0]              end_busy,
    input  logic              [NUM_PARTITIONS-1:0]              run_end,
    input  logic              [NUM_PARTITIONS-1:0][ COST_W-1:0] cost_effective,
    input  logic              [NUM_PARTITIONS-1:0]              fits_q,
    input  logic              [NUM_PARTITIONS-1:0]              fit_confirmed,
    input  logic              [NUM_PARTITIONS-1:0]              over_budget_q,
    input  logic              [NUM_PARTITIONS-1:0]              hold_expired_q,
    input  logic                                                budget_settling,
    output logic                                                status_fresh,
    output logic                                                commit,
    output logic              [NUM_PARTITIONS-1:0]              admit_go,
    output logic              [NUM_PARTITIONS-1:0]              resume_go,
    output logic                                                pick_is_resume,
    output logic                                                pick_counted,
    output logic              [        COST_W-1:0]              pick_cost,
    output blh_snap_req_t                                       sched_access_snap_req,
    input  logic                                                access_sched_snap_taken,
    input  blh_snap_rsp_t                                       access_sched_snap_rsp,
    output snap_state_e                                         snap_state_q,
    output logic              [        PART_W-1:0]              snap_part_q,
    output logic              [NUM_PARTITIONS-1:0]              snap_onehot,
    output logic                                                snap_start,
    output logic                                                snap_fail,
    output logic              [               3:0]              snap_fail_result
);

  localparam int unsigned P = NUM_PARTITIONS;

  logic [STATUS_WAIT_W-1:0] status_wait_q;

  logic snap_abort_q;
  logic snap_req_valid_q;
  blh_snap_status_e snap_status_q;
  logic snap_abort_now;
  logic snap_good;
  logic [P-1:0] budget_end_due;
  logic snap_budget_end;

  logic [P-1:0] admit_eligible;
  logic [P-1:0] resume_eligible;
  logic [P-1:0] candidate;
  logic [P-1:0] candidate_fit;
  logic [P-1:0][KEY_W-1:0] candidate_key;
  logic pick_valid_q;
  logic [P-1:0] pick_q;
  logic pick_still_valid;
  logic pick_fits;
  logic commit_blocked;

  // Wait after reset until the slice status has come back through the
  // fabric. A fabric stage cleared by the warm reset can show a guarded or
  // recovering slice as free until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_wait_q <= STATUS_WAIT_W'(STATUS_WAIT_CYCLES);
    end else if (status_wait_q != '0) begin
      status_wait_q <= status_wait_q - 1'b1;
    end
  end

  assign status_fresh = (status_wait_q == '0);

  // Snapshot of one admitted partition at a time
  always_comb begin
    snap_onehot = '0;
    snap_onehot[snap_part_q] = 1'b1;
  end

  assign snap_abort_now = snap_abort_q || abort_now[snap_part_q];
  assign snap_good = (snap_status_q == SNAP_OK) && !snap_abort_now;

  // A run held before its start still starts, and its slice reports stopped
  // before the cost is released. One that must end for budget ends here.
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      budget_end_due[p] = held_q[p] && ((BUDGET_W'(cost_q[p]) > cfg_budget) || hold_expired_q[p]);
    end
  end

  assign snap_budget_end = (budget_end_due & snap_onehot) != '0;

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
          if (access_sched_snap_taken) begin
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

  // Hold the request until Access shows it taken, from a flop of its own
  // that follows the request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_req_valid_q <= 1'b0;
    end else if (snap_state_q == SNAP_REQUEST) begin
      snap_req_valid_q <= !access_sched_snap_taken;
    end else begin
      snap_req_valid_q <= (snap_state_q == SNAP_IDLE) && (admit_go != '0);
    end
  end

  assign sched_access_snap_req.valid = snap_req_valid_q;
  assign sched_access_snap_req.partition = snap_part_q;

  // Pick the admission or resume candidate
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      logic [CLASS_W-1:0] class_rank;
      admit_eligible[p] = pending_q[p] && !admitted_q[p] && !cancel_q[p] && !over_budget_q[p] &&
          !cfg_update_mask[p] && !fabric_sched_status[p].faulted &&
          !fabric_sched_status[p].recovering && !fabric_sched_status[p].guarded &&
          !fabric_sched_status[p].busy && !diag_sched_report_pending[p] && !end_busy[p] &&
          !counted_q[p] && !release_q[p] && status_fresh;
      resume_eligible[p] = held_q[p] && admitted_q[p] && !aborting_q[p] && !release_q[p] &&
          !(snap_budget_end && snap_onehot[p]);
      candidate[p] = admit_eligible[p] || resume_eligible[p];
      candidate_fit[p] = fits_q[p] || (resume_eligible[p] && counted_q[p]);
      class_rank = CLASS_TIMER - (resume_eligible[p] ? run_class_q[p] : pending_class_q[p]);
      candidate_key[p] = {class_rank, cfg_prio[p], resume_eligible[p]};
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
  // two cycles old, so any budget change in that window blocks the commit,
  // and so does a run end.
  assign pick_still_valid = pick_valid_q && ((pick_q & candidate & ~abort_now) != '0);
  assign pick_is_resume = (pick_q & resume_eligible) != '0;
  assign pick_counted = (pick_q & counted_q) != '0;
  assign pick_fits = ((pick_q & fit_confirmed) != '0) || (pick_is_resume && pick_counted);

  assign commit_blocked = budget_settling || (!pick_is_resume && (snap_state_q != SNAP_IDLE)) ||
      (run_end != '0);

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

endmodule
