// Scheduler scoreboard

// Model with a state dump for failure reports
class sched_model_view extends blh_sched_model_pkg::blh_sched_model;
  typedef blh_sched_model_pkg::blh_sched_world blh_sched_world;
  function new(int unsigned parts, int unsigned latency);
    super.new(parts, latency);
  endfunction

  // Range of counted sums over the last cycles, kept per tick
  longint unsigned counted_low [$];
  longint unsigned counted_high[$];

  function void note_counted(int unsigned depth);
    longint unsigned low;
    longint unsigned high;
    low  = '1;
    high = 0;
    foreach (worlds[i]) begin
      if (worlds[i].counted() < low) low = worlds[i].counted();
      if (worlds[i].counted() > high) high = worlds[i].counted();
    end
    counted_low.push_back(low);
    counted_high.push_back(high);
    while (counted_low.size() > depth) begin
      void'(counted_low.pop_front());
      void'(counted_high.pop_front());
    end
  endfunction

  // The scheduler releases one cost per cycle, so after several runs end
  // together its sum passes through values between the model's states
  function string check_counted_range(longint unsigned counted, longint unsigned enforced,
                                      longint unsigned releasing);
    longint unsigned low;
    longint unsigned high;
    if (counted > enforced) return $sformatf("counted %0d above enforced %0d", counted, enforced);
    low  = '1;
    high = 0;
    foreach (counted_low[i]) begin
      if (counted_low[i] < low) low = counted_low[i];
      if (counted_high[i] > high) high = counted_high[i];
    end
    // Inputs not yet forced into the model may already act in the scheduler
    if (counted < low || counted > high) begin
      bit relevant[];
      counted_streams(relevant);
      foreach (worlds[i]) begin
        blh_sched_world variants[$];
        expand_streams(worlds[i], relevant, variants);
        foreach (variants[v]) begin
          if (variants[v].counted() < low) low = variants[v].counted();
          if (variants[v].counted() > high) high = variants[v].counted();
        end
      end
    end
    if (counted_low.size() == 0) return "";
    if (counted < low || counted > high + releasing) begin
      return
          $sformatf("counted %0d outside the model's recent range %0d to %0d", counted, low, high);
    end
    return "";
  endfunction

  // Whether a budget end of p is allowed in some state now
  function bit budget_end_allowed(int unsigned p);
    foreach (worlds[i]) begin
      if (worlds[i].held[p] && ((worlds[i].run_cost[p] > worlds[i].budget) ||
                                (worlds[i].hold_age[p] + slack >= worlds[i].hold_limit))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void dump();
    foreach (worlds[i]) begin
      $display("    state %0d: hash %h counted %0d budget %0d enforced %0d unseen %0d", i,
               worlds[i].hash(), worlds[i].counted(), worlds[i].budget, worlds[i].enforced,
               worlds[i].unseen.size());
      for (int unsigned p = 0; p < parts; p++) begin
        $display(
            "      p%0d pending %0d/%0d running %0d started %0d held %0d stopped %0d report %0d cost %0d mask %0d refusable %0d",
            p, worlds[i].pending[p], worlds[i].pending_class[p], worlds[i].running[p],
            worlds[i].started[p], worlds[i].held[p], worlds[i].stopped[p],
            worlds[i].report_pending[p], worlds[i].cost[p], worlds[i].update_mask[p],
            worlds[i].refusable_age[p]);
      end
      foreach (worlds[i].unseen[j]) begin
        $display("      unseen %s p%0d value %0d cycle %0d", worlds[i].unseen[j].kind.name(),
                 worlds[i].unseen[j].partition, worlds[i].unseen[j].value,
                 worlds[i].unseen[j].cycle);
      end
    end
  endfunction
endclass

class sched_scoreboard;
  virtual blh_sched_if vif;
  sched_knobs knobs;
  sched_slice_stub slices[P];
  sched_access_stub access;
  int unsigned errors;
  longint unsigned cycle;
  bit quiet;

  // Testbench view of every partition
  bit requested[P];
  bit uncertain[P];
  int unsigned request_class[P];
  longint unsigned last_request[P];
  longint unsigned request_cycles[P][$];
  int unsigned request_classes[P][$];
  int unsigned end_streak;
  bit running[P];
  bit in_snapshot[P];
  bit started[P];
  bit snap_aborted[P];
  bit rsp_seen[P];
  longint unsigned rsp_cycle[P];
  bit alt_aborted[P];
  bit abort_sent[P];
  bit [63:0] over_history[P];
  bit end_expected[P];
  blh_result_e end_expected_result[P];
  longint unsigned end_deadline[P];
  longint unsigned cancel_deadline[P];
  longint unsigned abort_deadline[P];
  int unsigned run_cost[P];
  longint unsigned last_abort[P];
  longint unsigned last_end[P];
  int unsigned eligible_cycles[P];
  longint unsigned admit_cycle[P];

  // Partitions passed over by a lower admission, each with the partition
  // admitted. Ends leave one a cycle, so a refusal can show up to the window
  // after the last cycle in which the cost was above the budget.
  localparam int unsigned REFUSAL_WINDOW = P + 8;
  bit refusal_awaited[P];
  longint unsigned refusal_deadline[P];
  int unsigned refusal_passed_by[P];

  // Fault reports not yet taken, from the run end that Diag counts to the
  // fall of its pending bit, as the scheduler sees them
  bit report_open[P];
  bit report_raised[P];
  longint unsigned fault_end_cycle[P];
  longint unsigned recover_taken_cycle[P];

  // Counters per partition
  int unsigned admissions[P];
  int unsigned starts[P];
  int unsigned run_ends[P];
  int unsigned snapshot_ends[P];
  int unsigned cancels[P];
  int unsigned refusals[P];
  int unsigned budget_ends[P];
  int unsigned recovers[P];
  int unsigned recovers_at_end[P];

  // Samples of the previous cycle
  blh_sched_cfg_t cfg_prev;
  logic [P-1:0] report_prev;
  logic [P-1:0] sm_request_prev;
  logic [P-1:0] sm_abort_prev;
  blh_slice_status_t status_prev[P];
  bit request_phase;

  // Reference model and the inputs it has been given
  sched_model_view model;
  blh_sched_model_pkg::blh_sched_model lagged[$];
  int unsigned decision_lag;
  int unsigned lag_accepts;
  longint unsigned ended_cycles[$];
  longint unsigned ended_costs[$];
  bit budget_end_seen[P];
  string last_invariant;
  string last_progress;
  int unsigned model_latency;
  int unsigned model_errors;
  int unsigned model_events;
  logic [P-1:0] hold_prev;
  longint unsigned hold_change_cycle[P];
  // Priorities of the last samples, oldest first, the first being the one
  // that ranks the decisions shown in this sample
  logic [P-1:0][PRIO_W-1:0] prio_history[$];
  logic [P-1:0] stop_taken;
  logic [P-1:0] faulted_prev;
  logic [P-1:0] recovering_prev;

  // Independent timer
  logic [31:0] timer_period;
  logic [31:0] timer_count;

  function new(virtual blh_sched_if vif, sched_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
    trace_on = $value$plusargs("trace=%d", trace_part);
    // A request can reach a decision of the large build's scheduler more
    // than six cycles after the ports, so allow ten there
    model_latency = (P > 4) ? 10 : 6;
    decision_lag = (P > 4) ? 6 : 8;
    lag_accepts = 0;
    model_errors = 0;
    model_events = 0;
    clear();
  endfunction

  // Start a fresh model from the registers as they are after reset
  function void new_model();
    int unsigned cost[];
    int unsigned prio[];
    cost = new[P];
    prio = new[P];
    for (int unsigned p = 0; p < P; p++) begin
      cost[p] = vif.cfg.cost[p];
      prio[p] = vif.cfg.prio[p];
    end
    model = new(P, model_latency);
    // Admissions wait behind one snapshot at a time, which the slow snapshot
    // phase stretches to about a hundred cycles
    model.slack = 400;
    model.prio_latency = PRIO_LATENCY;
    // A cancel ends within the cancel deadline checked below, so a state that
    // still waits for one after that is dropped
    model.cancel_slack = 2 * P + 8 + model_latency;
    // Cap the states so that a run stays short; dropping any fails the test.
    // The snapshot handshake crosses two unit port registers each way, which
    // keeps more admissions open at once in the large build.
    model.max_worlds = (P > 4) ? 8192 : 4096;
    model.configure(vif.cfg.budget, cost, prio, 64'(vif.cfg.update_mask), vif.cfg.hold_limit);
    lagged.delete();
    cfg_prev = vif.cfg;
    prio_history.delete();
    repeat (PRIO_LATENCY) prio_history.push_back(vif.cfg.prio);
  endfunction

  // The decision pipeline may act on a run end some cycles after the inputs
  // that came with it. Copies of the model from the last cycles go on taking
  // inputs but no scheduler events, and a decision legal in one is accepted.
  function string lag_check(string reason, int unsigned kind, int unsigned p);
    if (reason == "") return "";
    foreach (lagged[i]) begin
      blh_sched_model_pkg::blh_sched_model trial;
      string trial_reason;
      trial = lagged[i].copy();
      case (kind)
        0: trial_reason = trial.on_admit(p);
        1: trial_reason = trial.on_hold(p);
        default: trial_reason = trial.on_resume(p);
      endcase
      if (trial_reason == "") begin
        lag_accepts++;
        return "";
      end
    end
    return reason;
  endfunction

  // Accept a budget end that was allowed when the scheduler decided it
  function string end_check(string reason, int unsigned p, blh_result_e result, bit admitted);
    bit allowed;
    allowed = budget_end_seen[p];
    if ((result == RESULT_BUDGET) && admitted) begin
      budget_end_seen[p] = 0;
    end
    if ((reason != "") && (result == RESULT_BUDGET) && admitted && allowed) begin
      lag_accepts++;
      return "";
    end

    // A refusal is decided on the inputs of a few cycles before it shows, and
    // an admission decided later may already have acted on a newer budget
    if ((reason != "") && (result == RESULT_BUDGET) && !admitted) begin
      foreach (lagged[i]) begin
        blh_sched_model_pkg::blh_sched_model trial;
        trial = lagged[i].copy();
        if (trial.on_end(p, result, 0) == "") begin
          lag_accepts++;
          return "";
        end
      end
    end
    return reason;
  endfunction

  function void model_check(string reason);
    model_events++;
    model.note_counted(4 * (model_latency + 2 + P));
    if (trace_on && $test$plusargs("dump")) begin
      $display("  model after event at %0d:", cycle);
      model.dump();
    end
    if (reason != "") begin
      $display("ERROR: [%0d] model: %s", cycle, reason);
      if (trace_on) begin
        model.dump();
      end
      model_errors++;
      errors++;
    end
  endfunction

  function void clear();
    hold_prev = '0;
    stop_taken = '0;
    foreach (hold_change_cycle[p]) hold_change_cycle[p] = 0;
    faulted_prev = '0;
    recovering_prev = '0;
    cycle = 0;
    end_streak = 0;
    request_phase = 0;
    timer_period = '0;
    timer_count = '0;
    report_prev = '0;
    sm_request_prev = '0;
    sm_abort_prev = '0;
    for (int unsigned p = 0; p < P; p++) begin
      requested[p] = 0;
      uncertain[p] = 0;
      request_class[p] = 3;
      last_request[p] = 0;
      request_cycles[p].delete();
      request_classes[p].delete();
      running[p] = 0;
      in_snapshot[p] = 0;
      started[p] = 0;
      snap_aborted[p] = 0;
      rsp_seen[p] = 0;
      rsp_cycle[p] = 0;
      alt_aborted[p] = 0;
      end_expected[p] = 0;
      end_deadline[p] = 0;
      cancel_deadline[p] = 0;
      abort_deadline[p] = 0;
      last_abort[p] = 0;
      last_end[p] = 0;
      eligible_cycles[p] = 0;
      refusal_awaited[p] = 0;
      refusal_deadline[p] = 0;
      refusal_passed_by[p] = 0;
      status_prev[p] = '0;
      over_history[p] = '0;
      budget_end_seen[p] = 0;
      admissions[p] = 0;
      starts[p] = 0;
      run_ends[p] = 0;
      snapshot_ends[p] = 0;
      cancels[p] = 0;
      refusals[p] = 0;
      budget_ends[p] = 0;
      recovers[p] = 0;
      recovers_at_end[p] = 0;
      report_open[p] = 0;
      report_raised[p] = 0;
      fault_end_cycle[p] = 0;
      recover_taken_cycle[p] = '1;
    end
  endfunction

  bit trace_on;
  int unsigned trace_part;

  function void trace(int unsigned p, string text);
    if (trace_on && ((p == trace_part) || (trace_part >= P))) begin
      $display("  trace [%0d] p%0d %s", cycle, p, text);
    end
  endfunction

  function void fail(string text);
    $display("ERROR: [%0d] %s", cycle, text);
    errors++;
  endfunction

  // Cycles since the cost of p last exceeded the budget, counted from the
  // newest sample in the history
  function int unsigned last_over_age(int unsigned p);
    for (int unsigned age = 0; age < 64; age++) begin
      if (over_history[p][age]) return age;
    end
    return 64;
  endfunction

  function int unsigned key_of(int unsigned p, int unsigned class_code,
                              logic [P-1:0][PRIO_W-1:0] prio);
    return ((2 - class_code) << 3) | (int'(prio[p]) << 1);
  endfunction

  function void note_request(int unsigned p, int unsigned class_code);
    trace(p, $sformatf("request class %0d", class_code));
    foreach (lagged[i]) void'(lagged[i].request(p, class_code));
    model.request(p, class_code);
    last_request[p] = cycle;
    request_cycles[p].push_back(cycle);
    request_classes[p].push_back(class_code);
    if (!requested[p] || (class_code < request_class[p])) begin
      eligible_cycles[p] = 0;
    end
    refresh_request(p);
  endfunction

  function void refresh_request(int unsigned p);
    requested[p] = (request_cycles[p].size() != 0);
    request_class[p] = 3;
    foreach (request_classes[p][index]) begin
      if (request_classes[p][index] < request_class[p]) begin
        request_class[p] = request_classes[p][index];
      end
    end
  endfunction

  // Drop requests taken up to a cycle. Requests between the two bounds may
  // or may not have been taken, so the partition is left unchecked.
  function void consume_request(int unsigned p, longint unsigned sure, longint unsigned maybe);
    uncertain[p] = 0;
    while ((request_cycles[p].size() != 0) && (request_cycles[p][0] <= maybe)) begin
      if (request_cycles[p][0] > sure) begin
        uncertain[p] = 1;
      end
      void'(request_cycles[p].pop_front());
      void'(request_classes[p].pop_front());
    end
    refresh_request(p);
  endfunction

  // Check one sampled cycle
  function void step();
    blh_sched_cfg_t cfg;
    int unsigned activity;
    logic [P-1:0] abort_effective;
    logic [P-1:0] request_effective;
    cfg = vif.cfg;
    cycle++;

    // Budget invariant at the slices
    activity = 0;
    for (int unsigned p = 0; p < P; p++) begin
      if (slices[p].shifting()) begin
        activity += run_cost[p];
      end
    end
    if (activity > int'(vif.status.enforced)) begin
      fail($sformatf("shifting cost %0d above enforced budget %0d", activity, vif.status.enforced));
    end
    if (vif.status.counted > vif.status.enforced) begin
      fail($sformatf("counted %0d above enforced %0d", vif.status.counted, vif.status.enforced));
    end
    // Costs of runs that ended lately may still wait for their release
    while ((ended_cycles.size() != 0) && (ended_cycles[0] + 2 * P + 4 < cycle)) begin
      void'(ended_cycles.pop_front());
      void'(ended_costs.pop_front());
    end
    begin
      longint unsigned releasing;
      releasing = 0;
      foreach (ended_costs[i]) releasing += ended_costs[i];
      model_check(model.check_counted_range(vif.status.counted, vif.status.enforced, releasing));
    end

    // Admission, seen as a new snapshot request
    if (vif.snap_req.valid && !request_phase) begin
      int unsigned p;
      int unsigned key;
      p = vif.snap_req.partition;
      request_phase = 1;
      admissions[p]++;
      admit_cycle[p] = cycle;
      key = key_of(p, request_class[p], prio_history[0]);
      if (!requested[p] && !uncertain[p]) begin
        fail($sformatf("partition %0d admitted without a request", p));
      end
      if (running[p]) begin
        fail($sformatf("partition %0d admitted while running", p));
      end
      if (report_prev[p]) begin
        fail($sformatf("partition %0d admitted with a fault report waiting", p));
      end
      if (cfg_prev.update_mask[p]) begin
        fail($sformatf("partition %0d admitted while passed over", p));
      end
      if (status_prev[p].faulted || status_prev[p].recovering || status_prev[p].guarded ||
          status_prev[p].busy) begin
        fail($sformatf("partition %0d admitted while faulted, recovering or busy", p));
      end
      if (slices[p].state != sched_slice_stub::SLICE_IDLE) begin
        fail($sformatf("partition %0d admitted while its slice is still busy (%s)", p,
                       slices[p].state.name()));
      end
      if (BUDGET_W'(cfg_prev.cost[p]) > cfg_prev.budget) begin
        fail($sformatf("partition %0d admitted with cost above the budget", p));
      end
      if (refusal_awaited[p]) begin
        fail($sformatf(
             "partition %0d admitted, not refused, after partition %0d went ahead of it",
             p,
             refusal_passed_by[p]
             ));
        refusal_awaited[p] = 0;
      end
      for (int unsigned q = 0; q < P; q++) begin
        if ((q != p) && (eligible_cycles[q] >= DECISION_LATENCY) && !uncertain[q] && (key_of(
                q, request_class[q], prio_history[0]
            ) > key)) begin
          int unsigned over_age;
          over_age = last_over_age(q);
          // A refusal decided on a budget below the cost, a few cycles ago,
          // can still wait behind other ends and shows after this admission
          if (over_age < REFUSAL_WINDOW) begin
            trace(q, $sformatf("passed over by partition %0d, refusal awaited", p));
            if (!refusal_awaited[q]) begin
              refusal_awaited[q]   = 1;
              refusal_deadline[q]  = cycle + REFUSAL_WINDOW - over_age;
              refusal_passed_by[q] = p;
            end
          end else begin
            fail($sformatf("partition %0d admitted ahead of waiting partition %0d", p, q));
          end
        end
      end
      trace(p, $sformatf("admitted, class %0d", request_class[p]));
      model_check(lag_check(model.on_admit(p), 0, p));
      budget_end_seen[p] = 0;
      running[p] = 1;
      in_snapshot[p] = 1;
      started[p] = 0;
      snap_aborted[p] = 0;
      rsp_seen[p] = 0;
      alt_aborted[p] = 0;
      run_cost[p] = cfg_prev.cost[p];
      consume_request(p, cycle - 2, cycle - 2);
    end
    if (!vif.snap_req.valid) begin
      request_phase = 0;
    end

    // Snapshot outcome
    if (vif.snap_rsp.valid) begin
      int unsigned p;
      p = vif.snap_rsp.partition;
      if (!in_snapshot[p]) begin
        fail($sformatf("snapshot response for partition %0d not in snapshot", p));
      end
      rsp_seen[p]  = 1;
      rsp_cycle[p] = cycle;
      trace(p, $sformatf("snapshot %s", vif.snap_rsp.status.name()));
      if (snap_aborted[p]) begin
        end_expected[p] = 1;
        end_expected_result[p] = RESULT_ABORTED;
      end else if (vif.snap_rsp.status == SNAP_CRC) begin
        end_expected[p] = 1;
        end_expected_result[p] = RESULT_CRC;
      end else if (vif.snap_rsp.status == SNAP_CONFIG) begin
        end_expected[p] = 1;
        end_expected_result[p] = RESULT_CONFIG;
      end
      end_deadline[p] = cycle + 2 * P + 8;
    end

    // Starts toward the slices
    for (int unsigned p = 0; p < P; p++) begin
      if (vif.sched_ctrl[p].start) begin
        trace(p, "start");
        model_check(model.on_start(p));
        starts[p]++;
        if (!in_snapshot[p] || end_expected[p]) begin
          fail($sformatf("partition %0d started without a good snapshot", p));
        end
        in_snapshot[p] = 0;
        started[p] = 1;
        abort_sent[p] = 0;
      end
      if (vif.sched_ctrl[p].abort_run) begin
        abort_sent[p] = 1;
        abort_deadline[p] = 0;
        if (vif.sched_ctrl[p].abort_budget) begin
          trace(p, "budget abort");
          model_check(model.on_budget_abort(p));
        end
      end
    end

    // Holds and resumes as the slices are told
    for (int unsigned p = 0; p < P; p++) begin
      if (vif.sched_ctrl[p].hold && !hold_prev[p]) begin
        trace(p, "hold");
        model_check(lag_check(model.on_hold(p), 1, p));
      end else if (!vif.sched_ctrl[p].hold && hold_prev[p] && running[p]) begin
        trace(p, "resume");
        model_check(lag_check(model.on_resume(p), 2, p));
      end
      if (vif.sched_ctrl[p].hold != hold_prev[p]) begin
        hold_change_cycle[p] = cycle;
        stop_taken[p] = 1'b0;
      end
      hold_prev[p] = vif.sched_ctrl[p].hold;
    end

    // Run ends decided by the scheduler
    if (vif.diag_end.valid) begin
      int unsigned p;
      p = vif.diag_end.partition;
      last_end[p] = cycle;
      trace(p, $sformatf(
            "scheduler end %s admitted %0d", vif.diag_end.result.name(), vif.diag_end.admitted));
      model_check(end_check(
                  model.on_end(
                      p, vif.diag_end.result, vif.diag_end.admitted
                  ),
                  p,
                  vif.diag_end.result,
                  vif.diag_end.admitted
                  ));
      if (vif.diag_end.admitted) begin
        snapshot_ends[p]++;
        if (!end_expected[p] && in_snapshot[p] && hold_prev[p] &&
            (vif.diag_end.result == RESULT_BUDGET)) begin
          end_expected[p] = 1;
          end_expected_result[p] = RESULT_BUDGET;
        end
        if (!end_expected[p] || ((vif.diag_end.result != end_expected_result[p]) &&
                                 !(alt_aborted[p] && (vif.diag_end.result == RESULT_ABORTED))))
        begin
          fail($sformatf("partition %0d: unexpected admitted end %s", p, vif.diag_end.result.name()
               ));
        end
        end_expected[p] = 0;
        running[p] = 0;
        in_snapshot[p] = 0;
        ended_cycles.push_back(cycle);
        ended_costs.push_back(run_cost[p]);
      end else if (vif.diag_end.result == RESULT_ABORTED) begin
        cancels[p]++;
        if (cycle - last_abort[p] > 2 * P + 8) begin
          fail($sformatf("partition %0d cancelled with no abort", p));
        end
        cancel_deadline[p] = 0;
        consume_request(p, last_abort[p], last_abort[p]);
      end else if (vif.diag_end.result == RESULT_BUDGET) begin
        refusals[p]++;
        // Ends leave one a cycle, so a refusal waits behind the ends before it
        if ((over_history[p] & ((64'(1) << (8 + (end_streak < 56 ? end_streak : 56))) - 1)) == '0)
        begin
          fail($sformatf("partition %0d refused within the budget", p));
        end
        consume_request(p, cycle - 3 - end_streak, cycle - 3);
        refusal_awaited[p] = 0;
        // Requests left are pending only from after the refusal decision
        eligible_cycles[p] = 0;
        // A refusal decided before the abort may wait behind other ends. A
        // request taken after the abort is kept and does not owe the cancel.
        if ((cancel_deadline[p] != 0) && (last_abort[p] + 3 + end_streak >= cycle) &&
            (!requested[p] || (request_cycles[p][0] > last_abort[p]))) begin
          cancel_deadline[p] = 0;
        end
      end else begin
        fail($sformatf("partition %0d: scheduler end %s", p, vif.diag_end.result.name()));
      end
    end

    end_streak = vif.diag_end.valid ? end_streak + 1 : 0;

    // Run ends reported by the slices
    for (int unsigned p = 0; p < P; p++) begin
      if (vif.sched_status[p].done.valid) begin
        trace(p, $sformatf("slice done %s", vif.sched_status[p].done.result.name()));
        model_check(end_check(
                    model.on_end(
                        p, vif.sched_status[p].done.result, 1'b1
                    ),
                    p,
                    vif.sched_status[p].done.result,
                    1'b1
                    ));
      end
      if (vif.sched_ctrl[p].abort_run) begin
        trace(p, "abort_run sent");
      end
      if (vif.sched_status[p].done.valid && started[p]) begin
        ended_cycles.push_back(cycle);
        ended_costs.push_back(run_cost[p]);
        run_ends[p]++;
        if (vif.sched_status[p].done.result == RESULT_BUDGET) begin
          budget_ends[p]++;
        end
        started[p] = 0;
        running[p] = 0;
        abort_deadline[p] = 0;
        last_end[p] = cycle;
      end
    end

    // A recover goes out only once the report of the last fault end is taken,
    // and not while the slice still has a kept end to send
    for (int unsigned p = 0; p < P; p++) begin
      if (vif.sched_ctrl[p].recover) begin
        trace(p, "recover");
        recovers[p]++;
        if (report_open[p]) begin
          fail($sformatf("partition %0d recovered before the report of its end in cycle %0d was taken",
                         p, fault_end_cycle[p]));
        end
        if (status_prev[p].guarded) begin
          fail($sformatf("partition %0d recovered while its slice still keeps a run end", p));
        end
      end
      if (report_open[p] && vif.report_pending[p]) begin
        report_raised[p] = 1;
      end else if (report_open[p] && report_raised[p]) begin
        report_open[p] = 0;
      end
      if ((vif.sched_status[p].done.valid && (vif.sched_status[p].done.result != RESULT_PASS)) ||
          (vif.diag_end.valid && vif.diag_end.admitted && (vif.diag_end.partition == PART_W'(p))))
      begin
        report_open[p] = 1;
        report_raised[p] = 0;
        fault_end_cycle[p] = cycle;
        if (recover_taken_cycle[p] + 1 == cycle) begin
          recovers_at_end[p]++;
        end
      end
      if (vif.cmd.recover[p] && vif.sched_status[p].faulted) begin
        recover_taken_cycle[p] = cycle;
      end
    end

    // Deadlines
    for (int unsigned p = 0; p < P; p++) begin
      if (refusal_awaited[p] && (cycle > refusal_deadline[p])) begin
        fail($sformatf(
             "partition %0d admitted ahead of waiting partition %0d, which was not refused",
             refusal_passed_by[p],
             p
             ));
        refusal_awaited[p] = 0;
      end
      if (end_expected[p] && (cycle > end_deadline[p])) begin
        fail($sformatf("partition %0d: snapshot end not reported", p));
        end_expected[p] = 0;
      end
      if ((cancel_deadline[p] != 0) && (cycle > cancel_deadline[p])) begin
        fail($sformatf("partition %0d: pending request not cancelled by abort", p));
        cancel_deadline[p] = 0;
      end
      if ((abort_deadline[p] != 0) && (cycle > abort_deadline[p])) begin
        fail($sformatf("partition %0d: abort not passed to the slice", p));
        abort_deadline[p] = 0;
      end
    end

    // Aborts as the scheduler sees them
    abort_effective = sm_abort_prev | vif.cmd.abort_run;
    for (int unsigned p = 0; p < P; p++) begin
      if (abort_effective[p]) begin
        foreach (lagged[i]) lagged[i].abort(p, !sm_abort_prev[p]);
        model.abort(p, !sm_abort_prev[p]);
        trace(p, $sformatf(
              "abort, requested %0d running %0d started %0d dut pending %0d",
              requested[p],
              running[p],
              started[p],
              vif.status.pending[p]
              ));
        last_abort[p] = cycle;
        if (in_snapshot[p]) begin
          if (!rsp_seen[p]) begin
            snap_aborted[p] = 1;
          end else if (cycle <= rsp_cycle[p] + 1) begin
            end_expected[p] = 1;
            end_expected_result[p] = RESULT_ABORTED;
          end else if (end_expected[p]) begin
            alt_aborted[p] = 1;
          end
        end else if (started[p]) begin
          if ((abort_deadline[p] == 0) && !abort_sent[p]) begin
            abort_deadline[p] = cycle + 8;
          end
        end
        if (requested[p] && (cancel_deadline[p] == 0)) begin
          cancel_deadline[p] = cycle + 2 * P + 8;
        end
      end
    end

    // Requests as the scheduler sees them
    if (cfg.timer_period != timer_period) begin
      timer_count = cfg.timer_period;
    end else if ((timer_period != 0) && (timer_count == 1)) begin
      timer_count = timer_period;
      for (int unsigned p = 0; p < P; p++) begin
        if (cfg.periodic_mask[p] && !abort_effective[p]) begin
          note_request(p, 2);
        end
      end
    end else if (timer_count != 0) begin
      timer_count--;
    end
    timer_period = cfg.timer_period;
    request_effective = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (abort_effective[p]) begin
        continue;
      end
      if (sm_request_prev[p]) begin
        note_request(p, 0);
      end else if (vif.cmd.start[p] || (vif.cmd.keyon && cfg.keyon_mask[p])) begin
        note_request(p, 1);
      end
    end

    // Eligibility as the specification states it
    for (int unsigned p = 0; p < P; p++) begin
      bit eligible;
      eligible = requested[p] && !running[p] && !cfg.update_mask[p] &&
          !vif.sched_status[p].faulted && !vif.sched_status[p].recovering &&
          !vif.sched_status[p].guarded && !vif.sched_status[p].busy && !vif.report_pending[p] &&
          (BUDGET_W'(cfg.cost[p]) <= cfg.budget) && (cycle - last_end[p] > 4) &&
          (cycle - last_abort[p] > 4) && (cancel_deadline[p] == 0);
      eligible_cycles[p] = eligible ? eligible_cycles[p] + 1 : 0;
    end

    // The scheduler decides a budget end some cycles before the end shows
    for (int unsigned p = 0; p < P; p++) begin
      if (model.budget_end_allowed(p)) begin
        budget_end_seen[p] = 1;
      end
    end

    // Register writes and status changes for the model
    if (cfg.budget != cfg_prev.budget) begin
      foreach (lagged[i]) lagged[i].budget_write(cfg.budget);
      model.budget_write(cfg.budget);
      if (trace_on) $display("  trace [%0d] budget %0d", cycle, cfg.budget);
    end
    if (cfg.hold_limit != cfg_prev.hold_limit) begin
      foreach (lagged[i]) lagged[i].hold_limit_write(cfg.hold_limit);
      model.hold_limit_write(cfg.hold_limit);
    end
    if (cfg.update_mask != cfg_prev.update_mask) begin
      foreach (lagged[i]) lagged[i].update_mask_write(64'(cfg.update_mask));
      model.update_mask_write(64'(cfg.update_mask));
    end
    for (int unsigned p = 0; p < P; p++) begin
      if (cfg.cost[p] != cfg_prev.cost[p]) begin
        foreach (lagged[i]) lagged[i].cost_write(p, cfg.cost[p]);
        model.cost_write(p, cfg.cost[p]);
      end
      if (cfg.prio[p] != cfg_prev.prio[p]) begin
        foreach (lagged[i]) lagged[i].prio_write(p, cfg.prio[p]);
        model.prio_write(p, cfg.prio[p]);
      end
      if (vif.sched_status[p].faulted != faulted_prev[p]) begin
        foreach (lagged[i]) lagged[i].set_faulted(p, vif.sched_status[p].faulted);
        model.set_faulted(p, vif.sched_status[p].faulted);
      end
      if (vif.sched_status[p].recovering != recovering_prev[p]) begin
        foreach (lagged[i]) lagged[i].set_recovering(p, vif.sched_status[p].recovering);
        model.set_recovering(p, vif.sched_status[p].recovering);
      end
      // Take a stopped status only from a round trip plus three cycles after
      // the last hold change, as the scheduler does, because one seen earlier
      // may have left the slice before that change
      if (vif.sched_status[p].stopped && vif.sched_ctrl[p].hold && !stop_taken[p] &&
          cycle >= hold_change_cycle[p] + FABRIC_ROUND_TRIP + 3) begin
        stop_taken[p] = 1'b1;
        foreach (lagged[i]) void'(lagged[i].on_stopped(p));
        model_check(model.on_stopped(p));
      end
      if (report_prev[p] && !vif.report_pending[p]) begin
        foreach (lagged[i]) lagged[i].report_taken(p);
        model.report_taken(p);
      end
      faulted_prev[p] = vif.sched_status[p].faulted;
      recovering_prev[p] = vif.sched_status[p].recovering;
    end
    model.tick();
    foreach (lagged[i]) lagged[i].tick();
    model.note_counted(4 * (model_latency + 2 + P));
    lagged.push_back(model.copy());
    while (lagged.size() > decision_lag) begin
      void'(lagged.pop_front());
    end
    begin
      string reason;
      reason = model.check_invariants();
      if ((reason != "") && (reason != last_invariant)) begin
        model_check(reason);
      end
      last_invariant = reason;
    end
    begin
      string reason;
      reason = model.check_progress();
      if ((reason != "") && (last_progress == "")) begin
        model_check(reason);
        if (trace_on) begin
          $display(
              "  dut: pending %b running %b held %b counted %0d enforced %0d budget %0d mask %b report %b",
              vif.status.pending, vif.status.running, vif.status.held, vif.status.counted,
              vif.status.enforced, vif.cfg.budget, vif.cfg.update_mask, vif.report_pending);
          for (int unsigned p = 0; p < P; p++) begin
            $display("  dut: p%0d cost %0d prio %0d class %0d busy %0d faulted %0d recovering %0d",
                     p, vif.cfg.cost[p], vif.cfg.prio[p], request_class[p],
                     vif.sched_status[p].busy, vif.sched_status[p].faulted,
                     vif.sched_status[p].recovering);
          end
          model.dump();
        end
      end
      last_progress = reason;
    end

    for (int unsigned p = 0; p < P; p++) begin
      over_history[p] = {over_history[p][62:0], BUDGET_W'(cfg.cost[p]) > cfg.budget};
    end
    cfg_prev = cfg;
    prio_history.push_back(cfg.prio);
    void'(prio_history.pop_front());
    report_prev = vif.report_pending;
    sm_request_prev = vif.sm_test_req;
    sm_abort_prev = vif.sm_abort;
    for (int unsigned p = 0; p < P; p++) begin
      status_prev[p] = vif.sched_status[p];
    end
  endfunction

  // Everything settled after a drain
  function void check_idle();
    if (vif.status.pending != '0 || vif.status.running != '0 || vif.status.held != '0) begin
      fail($sformatf(
           "not idle: pending %h running %h held %h",
           vif.status.pending,
           vif.status.running,
           vif.status.held
           ));
    end
    if (vif.status.counted != '0) begin
      fail($sformatf("counted %0d left after the drain", vif.status.counted));
    end
    if (vif.status.enforced != vif.cfg.budget) begin
      fail($sformatf("enforced %0d differs from budget %0d", vif.status.enforced, vif.cfg.budget));
    end
    for (int unsigned p = 0; p < P; p++) begin
      if (requested[p] && !uncertain[p]) begin
        fail($sformatf("partition %0d request never served", p));
      end
      if (running[p] || end_expected[p]) begin
        fail($sformatf("partition %0d still running after the drain", p));
      end
      if (admissions[p] != starts[p] + snapshot_ends[p]) begin
        fail($sformatf(
             "partition %0d: %0d admissions, %0d starts, %0d snapshot ends",
             p,
             admissions[p],
             starts[p],
             snapshot_ends[p]
             ));
      end
      if (starts[p] != run_ends[p]) begin
        fail($sformatf("partition %0d: %0d starts, %0d run ends", p, starts[p], run_ends[p]));
      end
    end
  endfunction

  function void summary();
    int unsigned total_admissions;
    int unsigned total_cancels;
    int unsigned total_refusals;
    int unsigned total_snapshot_ends;
    int unsigned total_budget_ends;
    total_admissions = 0;
    total_cancels = 0;
    total_refusals = 0;
    total_snapshot_ends = 0;
    total_budget_ends = 0;
    for (int unsigned p = 0; p < P; p++) begin
      total_admissions += admissions[p];
      total_cancels += cancels[p];
      total_refusals += refusals[p];
      total_snapshot_ends += snapshot_ends[p];
      total_budget_ends += budget_ends[p];
    end
    $display("  admissions %0d, snapshot ends %0d, cancels %0d, refusals %0d, budget ends %0d",
             total_admissions, total_snapshot_ends, total_cancels, total_refusals,
             total_budget_ends);
    $display("  model: %0d events checked, %0d rejected, %0d accepted on an older view, %0d states",
             model_events, model_errors, lag_accepts, model.world_count());
    $display("  model: at most %0d states kept, cap %0d, %0d dropped", model.peak_worlds,
             model.max_worlds, model.overflows);
  endfunction

endclass
