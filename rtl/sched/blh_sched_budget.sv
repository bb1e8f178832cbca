// Scheduler budget accounting and holds

module blh_sched_budget
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [      BUDGET_W-1:0]               cfg_budget,
    input  logic [NUM_PARTITIONS-1:0][  COST_W-1:0] cfg_cost,
    input  logic [NUM_PARTITIONS-1:0][  PRIO_W-1:0] cfg_prio,
    input  logic [              31:0]               cfg_hold_limit,
    input  logic [NUM_PARTITIONS-1:0]               admitted_q,
    input  logic [NUM_PARTITIONS-1:0]               counted_q,
    input  logic [NUM_PARTITIONS-1:0]               held_q,
    input  logic [NUM_PARTITIONS-1:0]               release_q,
    input  logic [NUM_PARTITIONS-1:0][  COST_W-1:0] cost_q,
    input  logic [NUM_PARTITIONS-1:0][ CLASS_W-1:0] run_class_q,
    input  logic [NUM_PARTITIONS-1:0]               abort_now,
    input  logic [NUM_PARTITIONS-1:0]               run_end,
    input  logic                                    snap_fail,
    input  logic                                    commit,
    input  logic                                    pick_is_resume,
    input  logic                                    pick_counted,
    input  logic [        COST_W-1:0]               pick_cost,
    input  logic [NUM_PARTITIONS-1:0]               resume_go,
    output logic [NUM_PARTITIONS-1:0][  COST_W-1:0] cost_effective,
    output logic [NUM_PARTITIONS-1:0]               fits_q,
    output logic [NUM_PARTITIONS-1:0]               fit_confirmed,
    output logic [NUM_PARTITIONS-1:0]               over_budget_q,
    output logic                                    budget_settling,
    output logic [      BUDGET_W-1:0]               counted_sum_q,
    output logic [      BUDGET_W-1:0]               unheld_sum_q,
    output logic [      BUDGET_W-1:0]               enforced_q,
    output logic [NUM_PARTITIONS-1:0]               hold_go,
    output logic [NUM_PARTITIONS-1:0]               hold_expired_q,
    output logic [NUM_PARTITIONS-1:0]               hold_settled,
    output logic [NUM_PARTITIONS-1:0][SETTLE_W-1:0] hold_settle_q,
    output logic [NUM_PARTITIONS-1:0]               release_grant,
    output logic                                    release_issue
);

  localparam int unsigned P = NUM_PARTITIONS;

  logic [BUDGET_W-1:0] headroom_q;
  logic [1:0] unsafe_history_q;
  logic unsafe_now;
  logic config_unsafe;
  logic [P-1:0][COST_W-1:0] cost_cfg_q;
  logic [P-1:0][COST_W-1:0] fit_cost_q;

  logic [P-1:0] hold_eligible;
  logic [P-1:0][KEY_W-1:0] hold_key;
  logic hold_pick_valid_q;
  logic [P-1:0] hold_pick_q;
  logic [1:0] commit_history_q;
  logic [1:0] release_history_q;
  logic hold_blocked;
  logic hold_ready;
  logic hold_issue;
  logic [COST_W-1:0] hold_cost;

  logic [COST_W-1:0] release_cost;
  logic release_unheld;

  logic commit_counts;
  logic [BUDGET_W-1:0] counted_sum_added;
  logic [BUDGET_W-1:0] counted_sum_released;
  logic [BUDGET_W-1:0] unheld_sum_added;
  logic [BUDGET_W-1:0] unheld_sum_removed;
  logic [BUDGET_W-1:0] counted_sum_next;
  logic [BUDGET_W-1:0] unheld_sum_next;
  logic [COST_W-1:0] unheld_remove_cost;
  logic unheld_remove;

  logic [P-1:0][HOLD_COUNT_W-1:0] hold_count_q;

  // Take the latched cost of an admitted run, else the live one
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      cost_effective[p] = admitted_q[p] ? cost_q[p] : cfg_cost[p];
    end
  end

  // Flag any change that the fit flags have not seen yet
  assign config_unsafe = (cost_cfg_q != cfg_cost) || (cfg_budget != enforced_q) ||
      (counted_sum_q > cfg_budget);
  assign unsafe_now = commit || config_unsafe;

  // Follow the budget and compute the fit flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enforced_q <= '1;
      headroom_q <= '0;
      fits_q <= '0;
      fit_cost_q <= '0;
      unsafe_history_q <= '1;
      cost_cfg_q <= '0;
      over_budget_q <= '0;
    end else begin
      if (counted_sum_q <= cfg_budget) begin
        enforced_q <= cfg_budget;
      end
      headroom_q <= enforced_q - counted_sum_q;
      for (int unsigned p = 0; p < P; p++) begin
        fits_q[p] <= (BUDGET_W'(cost_effective[p]) <= headroom_q);
        fit_cost_q[p] <= cost_effective[p];
        over_budget_q[p] <= (BUDGET_W'(cfg_cost[p]) > cfg_budget);
      end
      unsafe_history_q <= {unsafe_history_q[0], unsafe_now};
      cost_cfg_q <= cfg_cost;
    end
  end

  // Confirm a fit flag only while its cost is still the one a commit would
  // latch. The cost switches from the latched to the configured value when a
  // run ends, and a run end alone changes no sum that would block the commit.
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      fit_confirmed[p] = fits_q[p] && (fit_cost_q[p] == cost_effective[p]);
    end
  end

  // Block commits on fit flags older than the last budget event. A release
  // also blocks, because the partition it frees is missing from a pick made
  // before the release.
  assign budget_settling = (unsafe_history_q != '0) || config_unsafe || release_issue ||
      (release_history_q != '0);

  // Pick the lowest-priority unheld run to hold
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold_eligible[p] = admitted_q[p] && counted_q[p] && !held_q[p] && !release_q[p];
      hold_key[p] = ~{CLASS_TIMER - run_class_q[p], cfg_prio[p], 1'b0};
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
  // in the unheld sum. A snapshot end and a commit block the hold last,
  // because they settle late.
  assign hold_blocked = (commit_history_q != '0) || (run_end != '0) || release_issue ||
      ((counted_q & ~admitted_q) != '0);

  assign hold_ready = hold_pick_valid_q && ((hold_pick_q & hold_eligible & ~abort_now) != '0) &&
      (unheld_sum_q > cfg_budget) && !hold_blocked && !snap_fail;
  assign hold_issue = hold_ready && !commit;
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

  // Form every next sum ahead of the commit and hold decisions, which settle
  // late and only select one. A release blocks both a commit and a hold, and
  // a commit blocks a hold, so no two of them meet in one cycle.
  assign commit_counts = commit && !(pick_is_resume && pick_counted);
  assign unheld_remove = hold_ready || (release_issue && release_unheld);
  assign unheld_remove_cost = release_issue ? release_cost : hold_cost;

  assign counted_sum_added = counted_sum_q + BUDGET_W'(pick_cost);
  assign counted_sum_released = counted_sum_q - BUDGET_W'(release_cost);
  assign unheld_sum_added = unheld_sum_q + BUDGET_W'(pick_cost);
  assign unheld_sum_removed = unheld_sum_q - BUDGET_W'(unheld_remove_cost);

  // Select the next sums by AND-OR rather than by muxes. Synthesis shares the
  // adders behind a mux, which would put the late select in front of them.
  always_comb begin
    counted_sum_next = ({BUDGET_W{commit_counts}} & counted_sum_added) |
        ({BUDGET_W{!commit_counts && release_issue}} & counted_sum_released) |
        ({BUDGET_W{!commit_counts && !release_issue}} & counted_sum_q);
    unheld_sum_next = ({BUDGET_W{commit}} & unheld_sum_added) |
        ({BUDGET_W{!commit && unheld_remove}} & unheld_sum_removed) |
        ({BUDGET_W{!commit && !unheld_remove}} & unheld_sum_q);
  end

  // Keep both running sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_sum_q <= '0;
      unheld_sum_q  <= '0;
    end else begin
      counted_sum_q <= counted_sum_next;
      unheld_sum_q  <= unheld_sum_next;
    end
  end

  // Time each hold and let the status settle after a hold change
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
        hold_expired_q[p] <= held_q[p] && (hold_count_q[p] >= cfg_hold_limit);
        if (hold_go[p] || resume_go[p]) begin
          hold_settle_q[p] <= SETTLE_W'(SETTLE_CYCLES);
        end else if (hold_settle_q[p] != '0) begin
          hold_settle_q[p] <= hold_settle_q[p] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      hold_settled[p] = (hold_settle_q[p] == '0);
    end
  end

endmodule
