// Scheduler tests of request classes, priorities and the budget, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_sched(output bit handled);
  handled = 1;
  case (name)
    "request_meets": request_meets();
    "source_priorities": source_priorities();
    "budget_held": budget_held();
    "dr16_budget_spacing": dr16_budget_spacing();
    default: handled = 0;
  endcase
endtask

localparam int unsigned ROUND_TRIP = blh_pkg::FABRIC_ROUND_TRIP;

// ---------------------------------------------------------------------------
// Request classes
// ---------------------------------------------------------------------------

blh_sched_model meet_model;
bit meet_watching;
int unsigned meet_admissions[$];
bit meet_admitted[PARTS];
bit meet_quiesce_q[PARTS];
int unsigned meet_model_errors;
// Requests held back from the model until the next admission of a partition
int meet_defer_for = -1;
// Set while a case reports the ends of the partition under test itself
bit meet_manual_ends;
int unsigned meet_deferred[$];
bit [PARTS-1:0] meet_mask;
int unsigned meet_prio[PARTS];

// Priority key of the specification, lower is better
static function int unsigned meet_key(int unsigned request_class, int unsigned prio);
  return 4 * request_class + (3 - prio);
endfunction

static function string class_name(int unsigned request_class);
  case (request_class)
    CLASS_SAFETY: return "safety";
    CLASS_SOFTWARE: return "software";
    default: return "timer";
  endcase
endfunction

function void meet_model_check(string reason);
  if (reason == "") return;
  meet_model_errors++;
  blh_top_log::error({"scheduler model: ", reason});
endfunction

// Follow admissions and run ends at the ports and check each in the model
task meet_watch();
  foreach (meet_quiesce_q[p]) meet_quiesce_q[p] = env.part_vif.quiesce_req[p];
  while (meet_watching) begin
    @(negedge env.part_vif.clk);
    for (int unsigned p = 0; p < PARTS; p++) begin
      if (env.part_vif.quiesce_req[p] && !meet_quiesce_q[p]) begin
        meet_admissions.push_back(p);
        meet_admitted[p] = 1;
        meet_model_check(meet_model.on_admit(p));
        if (int'(p) == meet_defer_for) begin
          foreach (meet_deferred[i]) meet_model.request(meet_deferred[i] / 4, meet_deferred[i] % 4);
          meet_deferred.delete();
          meet_defer_for = -1;
        end
      end
      meet_quiesce_q[p] = env.part_vif.quiesce_req[p];
      // A run ends after its release, so an ABORTED end while quiesce_req
      // is still high is the cancellation of the request behind the run
      if (env.sm.vif.done[p] && !(meet_manual_ends && p == MEET_PART)) begin
        bit admitted = meet_admitted[p] &&
            (!env.part_vif.quiesce_req[p] || env.sm.vif.result[p] != MODEL_ABORTED);
        meet_model_check(meet_model.on_end(p, env.sm.vif.result[p], admitted));
        if (admitted) meet_admitted[p] = 0;
      end
    end
    meet_model.tick();
  end
endtask

// Start the model from the registers written by meet_setup
task meet_start_model();
  int unsigned cost[] = new[PARTS];
  int unsigned prio[] = new[PARTS];
  foreach (cost[p]) begin
    cost[p] = env.scoreboard.cost[p];
    prio[p] = meet_prio[p];
  end
  meet_model = new(PARTS, 8);
  meet_model.configure(MEET_BUDGET, cost, prio, 64'(meet_mask), 64'hFFFF_FFFF);
  meet_watching = 1;
  fork
    meet_watch();
  join_none
endtask

task meet_stop_model();
  meet_watching = 0;
  env.wait_cycles(2);
  meet_model_check(meet_model.check_invariants());
  blh_top_log::info($sformatf("scheduler model: %0d states at most, %0d errors",
                              meet_model.peak_worlds, meet_model_errors));
endtask

task meet_write_prio(int unsigned p, int unsigned prio);
  env.apb.write(blh_top_regs::part_cost(p), (prio << 8) | env.scoreboard.cost[p]);
  meet_prio[p] = prio;
  if (meet_model != null) meet_model.prio_write(p, prio);
endtask

// Write UPDATE_MASK; the witness stays masked so it is never admitted
task meet_write_mask(bit [PARTS-1:0] mask);
  meet_mask = mask | (PARTS'(1) << MEET_WITNESS);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'(meet_mask));
  meet_model.update_mask_write(64'(meet_mask));
endtask

// Tell the model of a request now, or at p's next admission when deferred
function void meet_note_request(int unsigned p, int unsigned request_class, bit defer);
  if (defer) meet_deferred.push_back(4 * p + request_class);
  else meet_model.request(p, request_class);
endfunction

// One periodic-timer request for p. The masked witness takes the same
// expiry, so its PENDING bit shows the request, and it is then cancelled.
task meet_timer_request(int unsigned p, bit defer = 0);
  bit [31:0] pending = 0;
  blh_top_done_t done;
  bit seen;
  env.apb.write(blh_top_regs::PERIODIC_MASK, (32'h1 << p) | (32'h1 << MEET_WITNESS));
  env.apb.write(blh_top_regs::TIMER_PERIOD, GAP_TIMER_PERIOD);
  for (int unsigned waited = 0; waited < 100 && !pending[MEET_WITNESS]; waited++) begin
    env.apb.read(blh_top_regs::PENDING, pending);
  end

  // Tell the model at once, because an unmasked partition is admitted at the expiry
  if (pending[MEET_WITNESS]) begin
    meet_note_request(p, CLASS_TIMER, defer);
    meet_model.request(MEET_WITNESS, CLASS_TIMER);
  end
  env.apb.write(blh_top_regs::TIMER_PERIOD, 0);
  env.apb.write(blh_top_regs::PERIODIC_MASK, 0);
  if (!pending[MEET_WITNESS]) begin
    blh_top_log::error("the periodic timer did not expire");
    return;
  end

  // Cancel the witness
  env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << MEET_WITNESS);
  meet_model.abort(MEET_WITNESS, 1);
  env.wait_done(MEET_WITNESS, 400, done, seen);
  if (seen) blh_top_log::check("witness cancelled", done.result, MODEL_ABORTED);
endtask

// One request of a class: sm_test_req, CMD_START or CMD_KEYON, or the timer
task meet_request(int unsigned p, int unsigned request_class, bit keyon = 0, bit defer = 0);
  case (request_class)
    CLASS_SAFETY: begin
      env.sm.request(p);
      meet_note_request(p, CLASS_SAFETY, defer);
    end
    CLASS_SOFTWARE: begin
      if (keyon) begin
        env.apb.write(blh_top_regs::KEYON_MASK, 32'h1 << p);
        env.apb.write(blh_top_regs::CMD_KEYON, 32'h1);
      end else begin
        env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
      end
      meet_note_request(p, CLASS_SOFTWARE, defer);
    end
    default: meet_timer_request(p, defer);
  endcase
endtask

// Costs, priorities, budget and the two runs of the request tests
task meet_setup(ref blh_top_run run, ref blh_top_run rival_run);
  program_globals(MEET_BUDGET);
  env.apb.strict_waits = 0;
  for (int unsigned p = 0; p < PARTS; p++) begin
    env.apb.write(blh_top_regs::part_cost(p), 32'h100 | MEET_COST);
    env.scoreboard.cost[p] = MEET_COST;
    meet_prio[p] = 1;
  end
  meet_prio[MEET_PART] = MEET_PRIO;
  meet_prio[MEET_RIVAL] = MEET_RIVAL_PRIO;
  env.apb.write(blh_top_regs::part_cost(MEET_PART), (MEET_PRIO << 8) | MEET_COST);
  env.apb.write(blh_top_regs::part_cost(MEET_RIVAL), (MEET_RIVAL_PRIO << 8) | MEET_COST);
  meet_mask = PARTS'(1) << MEET_WITNESS;
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'(meet_mask));
  env.scoreboard.budget_check = 1;

  run = generic_run(MEET_PART, 2, 12, 12, 8, 0);
  gap_program(run);
  rival_run = generic_run(MEET_RIVAL, 1, 2, 2, 4, 0);
  gap_program(rival_run);
  meet_start_model();
endtask

// Wait for a run's end, check its result and let the partition settle
task meet_finish(blh_top_run run, string what);
  blh_top_done_t done;
  bit seen;
  int unsigned p = run.partition;
  env.wait_done(p, 100000, done, seen);
  if (seen) begin
    blh_top_log::check($sformatf("partition %0d sm_result, %s", p, what), done.result,
                       run.model.outcome(run.expected_crc));
    env.wait_released(p);
    env.scoreboard.check_complete(p);
  end
  env.disarm(p);
  env.wait_cycles(20);
endtask

// Check the admission order against the priority key
task meet_check_order(int unsigned expected[$], string what);
  string seen_text = "";
  string expected_text = "";
  foreach (meet_admissions[i]) seen_text = {seen_text, $sformatf(" %0d", meet_admissions[i])};
  foreach (expected[i]) expected_text = {expected_text, $sformatf(" %0d", expected[i])};
  blh_top_log::info($sformatf("%s: admitted%s", what, seen_text));
  if (seen_text != expected_text) begin
    blh_top_log::error($sformatf("%s: admitted%s, expected%s", what, seen_text, expected_text));
  end
  meet_admissions.delete();
endtask

// Nothing may stay pending or running once a case ends
task meet_check_idle(string what);
  bit [31:0] word;
  env.wait_cycles(40);
  env.apb.read(blh_top_regs::PENDING, word);
  blh_top_log::check({"PENDING after ", what}, word & ~(32'h1 << MEET_WITNESS), 0);
  env.apb.read(blh_top_regs::RUNNING, word);
  blh_top_log::check({"RUNNING after ", what}, word, 0);
endtask

// Rival pending at the merged class with a lower priority, so the partition
// under test goes first exactly when its merged class is the better of the two
task meet_rival_request(int unsigned request_class);
  meet_request(MEET_RIVAL, request_class);
endtask

// Expected admission order of the partition's pending class against the rival
function void meet_expect(int unsigned request_class, int unsigned rival_class, bit twice,
                          ref int unsigned order[$]);
  order.delete();
  if (twice) order.push_back(MEET_PART);
  if (meet_key(request_class, MEET_PRIO) < meet_key(rival_class, MEET_RIVAL_PRIO)) begin
    order.push_back(MEET_PART);
    order.push_back(MEET_RIVAL);
  end else begin
    order.push_back(MEET_RIVAL);
    order.push_back(MEET_PART);
  end
endfunction

// Two requests of different classes merge while the partition is pending
task meet_pending(blh_top_run run, blh_top_run rival_run, int unsigned first, int unsigned second);
  int unsigned order[$];
  int unsigned merged = (first < second) ? first : second;
  string what = $sformatf("%s then %s while pending", class_name(first), class_name(second));
  blh_top_log::info(what);
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));
  meet_request(MEET_PART, first);
  meet_request(MEET_PART, second);
  meet_rival_request(merged);
  env.arm(run);
  env.arm(rival_run);
  meet_admissions.delete();
  meet_write_mask('0);
  meet_expect(merged, merged, 0, order);
  meet_finish(order[0] == MEET_PART ? run : rival_run, what);
  meet_finish(order[0] == MEET_PART ? rival_run : run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// Two requests of different classes arrive while the partition runs. They
// merge into one request behind the run, which then meets the rival.
task meet_running(blh_top_run run, blh_top_run rival_run, int unsigned first, int unsigned second);
  int unsigned order[$];
  int unsigned merged = (first < second) ? first : second;
  int unsigned waited = 0;
  string what = $sformatf("%s then %s while running", class_name(first), class_name(second));
  blh_top_log::info(what);
  meet_write_mask(PARTS'(1) << MEET_RIVAL);
  meet_rival_request(merged);
  env.arm(run);
  env.arm(rival_run);
  meet_admissions.delete();
  meet_request(MEET_PART, CLASS_SOFTWARE);
  while (!(env.part_vif.scan_en[MEET_PART] && env.part_vif.clamp[MEET_PART]) && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  meet_request(MEET_PART, first);
  meet_request(MEET_PART, second);
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));
  if (!env.part_vif.scan_en[MEET_PART] && !env.part_vif.clamp[MEET_PART]) begin
    blh_top_log::error({"run ended before both requests arrived: ", what});
  end

  // Let the first run end, then release both
  meet_finish(run, {what, ", first run"});
  env.arm(run);
  meet_write_mask('0);
  meet_expect(merged, merged, 1, order);
  meet_finish(order[1] == MEET_PART ? run : rival_run, what);
  meet_finish(order[1] == MEET_PART ? rival_run : run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// Cycles from the completion of an unmasking write to the end of the
// partition's snapshot, seen as the first back-to-back window read that
// takes more than its two wait states
task meet_snapshot_window(blh_top_run run, output int unsigned window);
  int unsigned order[$];
  bit [31:0] word;
  bit error;
  bit held = 0;
  longint unsigned written;
  env.arm(run);
  meet_admissions.delete();
  meet_write_mask(PARTS'(1) << MEET_PART);
  meet_request(MEET_PART, CLASS_SOFTWARE);
  @(negedge env.part_vif.clk);
  meet_write_mask('0);
  written = env.cycle();
  for (int unsigned reads = 0; reads < 20 && !held; reads++) begin
    env.apb.transfer(0, blh_top_regs::window(MEET_PART, blh_top_regs::RUN_CTRL), 0, 4'h0, word,
                     error, 0, 1);
    held = env.apb.last_waits > 2;
  end
  window = int'(env.cycle() - written);
  if (!held) begin
    blh_top_log::error("no window read was held off by the snapshot");
    window = 0;
  end
  blh_top_log::info($sformatf("the snapshot releases a window read %0d cycles after the unmasking write",
                              window));
  meet_finish(run, "snapshot timing");
  order.push_back(MEET_PART);
  meet_check_order(order, "snapshot timing");
endtask

// Two requests of different classes arrive while the partition's snapshot copies
task meet_snapshot(blh_top_run run, blh_top_run rival_run, int unsigned window, int unsigned first,
                   int unsigned second);
  int unsigned order[$];
  int unsigned merged = (first < second) ? first : second;
  int unsigned start_at = window - 12;
  string what = $sformatf("%s then %s during the snapshot", class_name(first), class_name(second));
  blh_top_log::info(what);
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));
  meet_rival_request(merged);
  meet_request(MEET_PART, CLASS_SOFTWARE);
  env.arm(run);
  env.arm(rival_run);
  meet_admissions.delete();
  @(negedge env.part_vif.clk);
  meet_write_mask(PARTS'(1) << MEET_RIVAL);

  // The sm_test_req pulse and the CMD_START write land inside the window,
  // four cycles apart. The model hears of them at the admission.
  meet_defer_for = MEET_PART;
  fork
    begin
      env.wait_cycles((first == CLASS_SAFETY) ? start_at : start_at + 4);
      env.sm.request(MEET_PART);
      meet_note_request(MEET_PART, CLASS_SAFETY, 1);
    end
    begin
      bit [31:0] unused;
      bit error;
      env.wait_cycles((first == CLASS_SAFETY) ? start_at + 2 : start_at - 2);
      env.apb.transfer(1, blh_top_regs::CMD_START, 32'h1 << MEET_PART, 4'hF, unused, error, 0, 1);
      meet_note_request(MEET_PART, CLASS_SOFTWARE, 1);
    end
  join

  // Mask both again once quiesce_req shows the admission, because the model
  // takes the admission there, a round trip and more after the scheduler did
  for (
      int unsigned waited = 0; waited < 4000 && !env.part_vif.quiesce_req[MEET_PART]; waited++
  ) begin
    env.wait_cycles(1);
  end
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));

  // Both requests came after the admission, so the partition runs twice
  meet_finish(run, {what, ", first run"});
  env.arm(run);
  meet_write_mask('0);
  meet_expect(merged, merged, 1, order);
  meet_finish(order[1] == MEET_PART ? run : rival_run, what);
  meet_finish(order[1] == MEET_PART ? rival_run : run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// A run with a request queued behind it is aborted, and two requests of
// different classes follow the abort while its two ends are still going out.
// The abort ends the run and cancels the queued request, and the requests
// that came after it are kept and merged.
task meet_after_abort(blh_top_run run, blh_top_run rival_run, int unsigned first,
                      int unsigned delay);
  int unsigned order[$];
  int unsigned second = (first == CLASS_SAFETY) ? CLASS_SOFTWARE : CLASS_SAFETY;
  int unsigned waited = 0;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  string what = $sformatf("%s then %s %0d cycles after an abort", class_name(first),
                          class_name(second), delay);
  blh_top_log::info(what);
  meet_write_mask(PARTS'(1) << MEET_RIVAL);
  meet_rival_request(CLASS_SAFETY);
  env.arm(run, 0);
  env.arm(rival_run);
  meet_admissions.delete();
  meet_request(MEET_PART, CLASS_SOFTWARE);
  while (!(env.part_vif.scan_en[MEET_PART] && env.part_vif.clamp[MEET_PART]) && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  meet_request(MEET_PART, CLASS_SOFTWARE);
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));

  // Abort, then the two requests one and three cycles apart
  env.part_vif.cfg_stop[MEET_PART] = 1'b1;
  env.scoreboard.note_abort(MEET_PART);
  fork
    begin
      env.wait_cycles(1);
      env.sm.vif.abort[MEET_PART] = 1'b1;
      meet_model.abort(MEET_PART);
      env.wait_cycles(1);
      env.sm.vif.abort[MEET_PART] = 1'b0;
    end
    begin
      env.wait_cycles((first == CLASS_SAFETY) ? delay : delay + 2);
      env.sm.request(MEET_PART);
      meet_model.request(MEET_PART, CLASS_SAFETY);
    end
    begin
      bit [31:0] unused;
      bit error;
      env.wait_cycles((first == CLASS_SAFETY) ? delay + 1 : delay - 1);
      env.apb.transfer(1, blh_top_regs::CMD_START, 32'h1 << MEET_PART, 4'hF, unused, error, 0, 1);
      meet_model.request(MEET_PART, CLASS_SOFTWARE);
    end
  join

  // The run and the queued request both end with ABORTED, and only the run
  // gives a fault report
  for (int unsigned end_count = 0; end_count < 2; end_count++) begin
    env.wait_done(MEET_PART, 20000, done, seen);
    if (seen) blh_top_log::check({"result after ", what}, done.result, MODEL_ABORTED);
  end
  env.wait_report(MEET_PART, 4000, report, seen);
  if (!seen) blh_top_log::error({"no fault report for the aborted run, ", what});
  else blh_top_log::check({"fault code after ", what}, report.code, MODEL_ABORTED);
  meet_model.report_taken(MEET_PART);
  env.wait_released(MEET_PART);
  env.disarm(MEET_PART);
  env.part_vif.cfg_stop[MEET_PART] = 1'b0;
  env.wait_cycles(20);
  env.wait_report(MEET_PART, 10, report, seen);
  if (seen) blh_top_log::error({"a second fault report, ", what});

  // The kept requests meet the rival
  env.arm(run);
  meet_write_mask('0);
  meet_expect(CLASS_SAFETY, CLASS_SAFETY, 1, order);
  meet_finish(order[1] == MEET_PART ? run : rival_run, what);
  meet_finish(order[1] == MEET_PART ? rival_run : run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// Requests of partitions 0 to 3 cancelled together by one CMD_ABORT, so
// their cancellations leave one after another. The partition under test and
// its rival are requested again from both sources, the first request_at
// cycles after the abort. A safety request follows a software one a cycle
// later, and a software request follows a safety one three cycles later,
// because CMD_START must wait for the APB port. Both requests are kept.
task meet_cancel_burst(blh_top_run run, blh_top_run rival_run, bit software_first,
                       int unsigned request_at);
  int unsigned order[$];
  bit [31:0] both = (32'h1 << MEET_PART) | (32'h1 << MEET_RIVAL);
  int unsigned cancelled[4] = '{0, MEET_PART, MEET_RIVAL, MEET_WITNESS};
  string what = $sformatf("%s first %0d cycles after a burst of cancellations",
                          software_first ? "software" : "safety", request_at);
  blh_top_log::info(what);
  meet_write_mask((PARTS'(1) << 0) | (PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));
  foreach (cancelled[i]) meet_request(cancelled[i], CLASS_SAFETY);
  env.arm(run);
  env.arm(rival_run);
  meet_admissions.delete();

  // Cancel all four, then request the two again
  fork
    begin
      bit [31:0] unused;
      bit error;
      env.apb.transfer(1, blh_top_regs::CMD_ABORT, 32'hF, 4'hF, unused, error, 0, 1);
      foreach (cancelled[i]) meet_model.abort(cancelled[i], 1);
    end
    begin
      env.wait_cycles(software_first ? request_at + 2 : request_at + 3);
      begin
        bit [31:0] unused;
        bit error;
        env.apb.transfer(1, blh_top_regs::CMD_START, both, 4'hF, unused, error, 0, 1);
      end
      meet_model.request(MEET_PART, CLASS_SOFTWARE);
      meet_model.request(MEET_RIVAL, CLASS_SOFTWARE);
    end
    begin
      env.wait_cycles(software_first ? request_at + 4 : request_at + 1);
      @(negedge env.part_vif.clk);
      env.sm.vif.test_req = PARTS'(both);
      meet_model.request(MEET_PART, CLASS_SAFETY);
      meet_model.request(MEET_RIVAL, CLASS_SAFETY);
      @(negedge env.part_vif.clk);
      env.sm.vif.test_req = '0;
    end
  join

  // Four cancellations, each ABORTED with no report
  foreach (cancelled[i]) gap_expect_end(cancelled[i], MODEL_ABORTED, 0, what);

  // The kept requests are admitted by priority
  meet_write_mask('0);
  order.push_back(MEET_PART);
  order.push_back(MEET_RIVAL);
  meet_finish(run, what);
  meet_finish(rival_run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// Cycles from quiesce_req rising to sm_done of the short run
int unsigned meet_end_length;

// A run with a request queued behind it is aborted close to its end, so the
// cancellation of the queued request may have to wait for the run's own end.
// A software request and a safety request follow the abort a cycle apart,
// the first request_at cycles after it, and are kept.
task meet_abort_at_end(blh_top_run run, blh_top_run rival_run, bit software_first,
                       int unsigned lead, int unsigned request_at);
  int unsigned order[$];
  int unsigned waited = 0;
  int unsigned lead_limit = SM_ABORT_LEAD;
  longint unsigned raised = 0;
  longint unsigned aborted;
  longint unsigned ends[$];
  int unsigned results[$];
  int run_end = -1;
  blh_top_report_t report;
  blh_top_done_t taken;
  bit seen;
  string what = $sformatf("%s first %0d cycles after an abort about %0d cycles before the end",
                          software_first ? "software" : "safety", request_at, lead);
  blh_top_log::info(what);
  meet_write_mask(PARTS'(1) << MEET_RIVAL);
  meet_rival_request(CLASS_SAFETY);
  env.arm(run, 0);
  env.arm(rival_run);
  meet_admissions.delete();
  meet_request(MEET_PART, CLASS_SOFTWARE);
  while (!env.part_vif.quiesce_req[MEET_PART] && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  raised = env.cycle();
  while (!(env.part_vif.scan_en[MEET_PART] && env.part_vif.clamp[MEET_PART]) && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  meet_request(MEET_PART, CLASS_SOFTWARE);
  meet_write_mask((PARTS'(1) << MEET_PART) | (PARTS'(1) << MEET_RIVAL));

  // Note both ends from here on. Which end is the run's shows only from the
  // results, so the model hears of them once both have come.
  meet_manual_ends = 1;
  fork
    for (int unsigned cycle = 0; cycle < 20000 && ends.size() < 2; cycle++) begin
      env.wait_cycles(1);
      if (env.sm.vif.done[MEET_PART]) begin
        ends.push_back(env.cycle());
        results.push_back(env.sm.vif.result[MEET_PART]);
      end
    end
  join_none
  while (env.cycle() + lead + 1 < raised + meet_end_length) env.wait_cycles(1);

  // Abort, then the two kept requests
  env.part_vif.cfg_stop[MEET_PART] = 1'b1;
  env.scoreboard.note_abort(MEET_PART);
  aborted = env.cycle() + 1;
  fork
    begin
      env.wait_cycles(1);
      env.sm.vif.abort[MEET_PART] = 1'b1;
      meet_model.abort(MEET_PART);
      env.wait_cycles(1);
      env.sm.vif.abort[MEET_PART] = 1'b0;
    end
    begin
      env.wait_cycles(software_first ? request_at - 1 : request_at);
      begin
        bit [31:0] unused;
        bit error;
        env.apb.transfer(1, blh_top_regs::CMD_START, 32'h1 << MEET_PART, 4'hF, unused, error, 0,
                         1);
      end
      meet_model.request(MEET_PART, CLASS_SOFTWARE);
    end
    begin
      env.wait_cycles(software_first ? request_at + 1 : request_at);
      env.sm.request(MEET_PART);
      meet_model.request(MEET_PART, CLASS_SAFETY);
    end
  join
  for (int unsigned cycle = 0; cycle < 20000 && ends.size() < 2; cycle++) env.wait_cycles(1);
  env.wait_cycles(1);
  void'(env.sm.take_done(MEET_PART, taken));
  void'(env.sm.take_done(MEET_PART, taken));

  // One end is the cancellation, ABORTED. The run is ABORTED when the abort
  // came early enough before its own end and PASS otherwise, so a PASS must
  // come sooner after the abort than that, and two ABORTED ends need one
  // that came late enough to be the run's.
  if (ends.size() < 2) begin
    blh_top_log::error($sformatf("%s: %0d ends, expected the run's and the cancellation's", what,
                                 ends.size()));
  end else begin
    foreach (ends[i]) if (results[i] != MODEL_ABORTED) run_end = i;
    foreach (ends[i]) begin
      bit admitted = (run_end < 0) ? (i == 0) : (i == run_end);
      meet_model_check(meet_model.on_end(MEET_PART, results[i], admitted));
    end
    blh_top_log::info($sformatf("%s: ends %0d and %0d cycles after the abort with %0d and %0d",
                                what, longint'(ends[0]) - longint'(aborted),
                                longint'(ends[1]) - longint'(aborted), results[0], results[1]));
    if (ends[0] == ends[1]) blh_top_log::error({"two ends in one cycle, ", what});
    if (run_end >= 0) begin
      blh_top_log::check({"run result, ", what}, results[run_end], MODEL_PASS);
      blh_top_log::check({"cancellation result, ", what}, results[1-run_end], MODEL_ABORTED);
      if (longint'(ends[run_end]) - longint'(aborted) >= longint'(lead_limit)) begin
        blh_top_log::error({"PASS although the abort came in time, ", what});
      end
    end else begin
      if (longint'(ends[1]) - longint'(aborted) < longint'(lead_limit)) begin
        blh_top_log::error({"run ABORTED although the abort came too late, ", what});
      end
      env.wait_report(MEET_PART, 4000, report, seen);
      if (!seen) blh_top_log::error({"no fault report for the aborted run, ", what});
      meet_model.report_taken(MEET_PART);
    end
  end
  meet_admitted[MEET_PART] = 0;
  meet_manual_ends = 0;
  env.wait_released(MEET_PART);
  env.disarm(MEET_PART);
  env.part_vif.cfg_stop[MEET_PART] = 1'b0;
  env.wait_cycles(20);
  env.wait_report(MEET_PART, 10, report, seen);
  if (seen) blh_top_log::error($sformatf("fault report code %0d, %s", report.code, what));

  // The kept requests meet the rival
  env.arm(run);
  meet_write_mask('0);
  meet_expect(CLASS_SAFETY, CLASS_SAFETY, 1, order);
  meet_finish(order[1] == MEET_PART ? run : rival_run, what);
  meet_finish(order[1] == MEET_PART ? rival_run : run, what);
  meet_check_order(order, what);
  meet_check_idle(what);
endtask

// Time the short run from quiesce_req to sm_done
task meet_time_end(blh_top_run run);
  int unsigned order[$];
  longint unsigned raised = 0;
  blh_top_done_t done;
  bit seen;
  env.arm(run);
  meet_admissions.delete();
  meet_request(MEET_PART, CLASS_SOFTWARE);
  for (int unsigned waited = 0; waited < 4000 && !env.part_vif.quiesce_req[MEET_PART]; waited++) begin
    env.wait_cycles(1);
  end
  raised = env.cycle();
  env.wait_done(MEET_PART, 20000, done, seen);
  meet_end_length = int'(env.cycle() - raised);
  blh_top_log::info($sformatf("the short run ends %0d cycles after quiesce_req rises",
                              meet_end_length));
  env.wait_released(MEET_PART);
  env.disarm(MEET_PART);
  env.wait_cycles(20);
  order.push_back(MEET_PART);
  meet_check_order(order, "short run timing");
endtask

// Requests of different sources for one partition meet before its
// admission, during its snapshot and while it runs
task request_meets();
  blh_top_run run;
  blh_top_run rival_run;
  int unsigned window;
  meet_setup(run, rival_run);

  // Every ordered pair of classes, before the admission and while running
  for (int unsigned first = 0; first < 3; first++) begin
    for (int unsigned second = 0; second < 3; second++) begin
      if (first == second) continue;
      meet_pending(run, rival_run, first, second);
      meet_running(run, rival_run, first, second);
    end
  end

  // Safety and software requests in both orders shortly after an abort
  for (int unsigned delay = 1; delay <= 6; delay++) begin
    meet_after_abort(run, rival_run, CLASS_SAFETY, delay);
    meet_after_abort(run, rival_run, CLASS_SOFTWARE, delay);
  end

  // After a burst of cancellations that leave one per cycle
  for (int unsigned request_at = 1; request_at <= 4; request_at++) begin
    meet_cancel_burst(run, rival_run, 1, request_at);
    meet_cancel_burst(run, rival_run, 0, request_at);
  end

  // The same close to the end of a short run, up to one cycle beyond the
  // lead that lets the abort change the result
  run = generic_run(MEET_PART, 1, 4, 4, 4, 0);
  gap_program(run);
  meet_time_end(run);
  for (int unsigned lead = 0; lead <= SM_ABORT_LEAD + 1; lead++) begin
    for (int unsigned request_at = 1; request_at <= 3; request_at++) begin
      meet_abort_at_end(run, rival_run, 1, lead, request_at);
      meet_abort_at_end(run, rival_run, 0, lead, request_at);
    end
  end

  // Safety and software requests in both orders inside the snapshot of a
  // sixteen-entry table, which copies for at least sixteen cycles
  run = generic_run(MEET_PART, 16, 1, 1, 8, 0);
  gap_program(run);
  meet_snapshot_window(run, window);
  if (window < 20) begin
    blh_top_log::error($sformatf("snapshot window of %0d cycles too short to place requests",
                                 window));
  end else begin
    meet_snapshot(run, rival_run, window, CLASS_SAFETY, CLASS_SOFTWARE);
    meet_snapshot(run, rival_run, window, CLASS_SOFTWARE, CLASS_SAFETY);
  end
  meet_stop_model();
endtask

// Admissions from every source at every priority
task source_priorities();
  blh_top_run run;
  blh_top_run rival_run;
  meet_setup(run, rival_run);
  for (int unsigned prio = 0; prio < 4; prio++) begin
    meet_write_prio(MEET_PART, prio);
    for (int unsigned request_class = 0; request_class < 3; request_class++) begin
      string what = $sformatf("%s request at priority %0d", class_name(request_class), prio);
      int unsigned order[$];
      blh_top_log::info(what);
      order.push_back(MEET_PART);
      env.arm(run);
      meet_request(MEET_PART, request_class, prio % 2);
      meet_finish(run, what);
      meet_check_order(order, what);
    end
  end
  meet_check_idle("every source and priority");
  meet_stop_model();

  // The model takes admissions at quiesce_req, after the snapshot, so it
  // cannot place a priority write between a decision and its quiesce_req.
  // These orders are checked against the rule alone.
  env.apb.write(blh_top_regs::part_cost(MEET_PART), (MEET_PRIO << 8) | MEET_COST);
  for (int offset = -2; offset <= 3; offset++) meet_prio_write(run, rival_run, offset);
  meet_check_idle("priority writes around a request");
endtask

// A PART_COST write completes offset cycles after the safety manager
// requests both partitions in one cycle, and lifts the rival above the
// partition under test. The new priority ranks those requests exactly when
// the write completes no later than PRIO_LEAD cycles after them.
localparam int PRIO_LEAD = 1;

task meet_prio_write(blh_top_run run, blh_top_run rival_run, int offset);
  longint unsigned request_cycle;
  longint unsigned done_cycle;
  int measured;
  int expected;
  int first = -1;
  bit [31:0] unused;
  bit error;
  string what = $sformatf("PART_COST write %0d cycles after the request", offset);
  blh_top_log::info(what);
  env.apb.write(blh_top_regs::part_cost(MEET_RIVAL), (MEET_RIVAL_PRIO << 8) | MEET_COST);
  env.arm(run);
  env.arm(rival_run);

  // Start the write in cycle 1, so that it completes in cycle 3
  env.wait_cycles(1);
  fork
    begin
      env.wait_cycles(3 - offset);
      request_cycle = env.cycle();
      env.sm.vif.test_req[MEET_PART]  = 1'b1;
      env.sm.vif.test_req[MEET_RIVAL] = 1'b1;
      env.wait_cycles(1);
      env.sm.vif.test_req[MEET_PART]  = 1'b0;
      env.sm.vif.test_req[MEET_RIVAL] = 1'b0;
    end
    begin
      env.wait_cycles(1);
      env.apb.transfer(1, blh_top_regs::part_cost(MEET_RIVAL), (3 << 8) | MEET_COST, 4'hF, unused,
                       error, 0, 1);
      done_cycle = env.cycle() - 1;
    end
  join
  measured = int'(done_cycle) - int'(request_cycle);
  if (error) blh_top_log::error({what, ": write refused"});
  if (measured != offset) begin
    blh_top_log::error($sformatf("%s: the write completed %0d cycles after the request", what,
                                 measured));
  end

  // Take the first partition to raise quiesce_req
  if (env.part_vif.quiesce_req[MEET_PART] || env.part_vif.quiesce_req[MEET_RIVAL]) begin
    blh_top_log::error({what, ": quiesce_req already high"});
  end
  for (int unsigned waited = 0; waited < 20000 && first < 0; waited++) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[MEET_RIVAL]) first = MEET_RIVAL;
    else if (env.part_vif.quiesce_req[MEET_PART]) first = MEET_PART;
  end
  expected = (measured <= PRIO_LEAD) ? MEET_RIVAL : MEET_PART;
  blh_top_log::info($sformatf("%s: partition %0d admitted first", what, first));
  if (first != expected) begin
    blh_top_log::error($sformatf("%s: partition %0d admitted first, expected %0d", what, first,
                                 expected));
  end
  meet_finish(expected == MEET_PART ? run : rival_run, what);
  meet_finish(expected == MEET_PART ? rival_run : run, what);
endtask

// ---------------------------------------------------------------------------
// Budget written while a run is held
// ---------------------------------------------------------------------------

// Two runs of cost 2 under a budget of 3 hold one of them. The budget is then
// lowered to 2 and raised again while that run is held, and both runs must
// finish with the model's result.
task budget_held();
  blh_top_run runs[2];
  blh_top_done_t done;
  bit seen;
  bit [31:0] held;
  int unsigned parts[2] = '{1, 2};
  program_globals();

  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.apb.write(blh_top_regs::part_cost(p), 32'h102);
    env.scoreboard.cost[p] = 2;
    runs[i] = generic_run(p, 2, 24, 24, 8, 0);
    runs[i].compute();
    env.program_config(runs[i]);
    env.program_table(runs[i]);
    env.arm(runs[i], 0);
  end
  foreach (parts[i]) env.sm.request(parts[i]);
  env.wait_cycles(300);

  // Hold one run, then lower and raise the budget while it is held
  env.apb.write(blh_top_regs::BUDGET, 3);
  env.scoreboard.budget_write(3);
  held = 0;
  for (int unsigned cycle = 0; cycle < 2000 && held == 0; cycle++) begin
    env.wait_cycles(20);
    env.apb.read(blh_top_regs::HELD, held);
  end
  if (held == 0) blh_top_log::error("no run held under a budget of 3");
  env.apb.write(blh_top_regs::BUDGET, 2);
  env.scoreboard.budget_write(2);
  env.wait_cycles(200);
  env.apb.read(blh_top_regs::HELD, held);
  if (held == 0) blh_top_log::error("no run held under a budget of 2");
  env.apb.write(blh_top_regs::BUDGET, 100);
  env.scoreboard.budget_write(100);

  // Both runs finish as the model says
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.wait_done(p, 200_000, done, seen);
    if (seen) begin
      blh_top_log::check($sformatf("partition %0d sm_result", p), done.result,
                         runs[i].model.outcome(runs[i].expected_crc));
    end
    env.wait_released(p);
    env.disarm(p);
  end
  env.check_counters();
endtask

// ---------------------------------------------------------------------------
// Budget writes spaced by fabric round trips
// ---------------------------------------------------------------------------

// One read of COUNTED, checked once the shift pulses after it are known
typedef struct {
  longint unsigned setup;
  longint unsigned ready;
  bit [31:0] value;
} spacing_read_t;

bit spacing_on;
bit spacing_reader_pause;
bit spacing_reader_idle;
int unsigned spacing_parts[$];
longint unsigned spacing_pulses[PARTS][$];
spacing_read_t spacing_reads[$];
int unsigned spacing_budget_values[$];
int unsigned spacing_reads_checked;
int unsigned spacing_reads_binding;
int unsigned spacing_errors;

function void spacing_error(string message);
  spacing_errors++;
  if (spacing_errors <= 12) blh_top_log::error(message);
endfunction

// Record every shift pulse at the scan cells
task spacing_monitor();
  while (spacing_on) begin
    env.wait_cycles(1);
    foreach (spacing_parts[i]) begin
      int unsigned p = spacing_parts[i];
      if (env.part_vif.shift_pulse[p]) spacing_pulses[p].push_back(env.cycle());
    end
  end
endtask

// Return 1 if p shifted at every shift period from first to last
function bit spacing_continuous(int unsigned p, longint unsigned first, longint unsigned last);
  longint unsigned previous = 0;
  bit started = 0;
  int unsigned period = env.scoreboard.divider[p];
  foreach (spacing_pulses[p][i]) begin
    longint unsigned pulse = spacing_pulses[p][i];
    if (!started) begin
      if (pulse <= first && (i + 1 == spacing_pulses[p].size() || spacing_pulses[p][i+1] > first))
      begin
        started  = 1;
        previous = pulse;
      end
      continue;
    end
    if (pulse - previous != period) return 0;
    if (pulse >= last) return 1;
    previous = pulse;
  end
  return 0;
endfunction

// Check one COUNTED read. A run that kept shifting at every shift period
// across the read, from a round trip before it, had not stopped, so its
// cost must be in the counted sum.
function void spacing_check_read(spacing_read_t item);
  int unsigned counted = item.value[15:0];
  int unsigned enforced = item.value[31:16];
  int unsigned needed = 0;
  bit known = 0;
  foreach (spacing_budget_values[i]) if (spacing_budget_values[i] == enforced) known = 1;
  if (counted > enforced) begin
    spacing_error(
        $sformatf(
        "COUNTED %h: counted %0d above the enforced budget %0d", item.value, counted, enforced));
  end
  if (!known) begin
    spacing_error($sformatf(
                  "COUNTED %h: enforced budget %0d was never written", item.value, enforced));
  end
  foreach (spacing_parts[i]) begin
    int unsigned p = spacing_parts[i];
    if (spacing_continuous(p, item.setup - ROUND_TRIP, item.ready + 1)) begin
      needed += env.scoreboard.cost[p];
    end
  end
  spacing_reads_checked++;
  if (needed > 0) spacing_reads_binding++;
  if (counted < needed) begin
    spacing_error($sformatf(
                  "COUNTED %h read in cycles %0d to %0d: counted %0d, but runs of cost %0d kept shifting across the read",
                  item.value,
                  item.setup,
                  item.ready,
                  counted,
                  needed
                  ));
  end
endfunction

// Read COUNTED back to back, and check each read once the pulses after it are known
task spacing_reader();
  while (spacing_on) begin
    spacing_read_t item;
    bit error;
    if (spacing_reader_pause) begin
      spacing_reader_idle = 1;
      env.wait_cycles(1);
      continue;
    end
    spacing_reader_idle = 0;
    env.apb.transfer(0, blh_top_regs::COUNTED, 0, 0, item.value, error, 0);
    item.ready = env.cycle() - 1;
    item.setup = item.ready - 1 - env.apb.last_waits;
    if (error) spacing_error("COUNTED read refused");
    spacing_reads.push_back(item);
    while (spacing_reads.size() > 0 && env.cycle() > spacing_reads[0].ready + 20) begin
      spacing_check_read(spacing_reads.pop_front());
    end
  end
  spacing_reader_idle = 1;
endtask

// Write BUDGET in the current cycle; return the cycle its write completes
task spacing_write(int unsigned value, output longint unsigned done_cycle);
  bit [31:0] unused;
  bit error;
  env.scoreboard.budget_write(value);
  spacing_budget_values.push_back(value);
  env.apb.transfer(1, blh_top_regs::BUDGET, value, 4'hF, unused, error, 0, 1);
  done_cycle = env.cycle() - 1;
  if (error) spacing_error($sformatf("BUDGET write %0d refused", value));
endtask

// Write a list of budgets whose writes complete spacing cycles apart, and
// request a partition from the safety manager as the last one completes
task spacing_sequence(int unsigned values[$], int unsigned spacing, int request_part = -1);
  longint unsigned done_cycle;
  spacing_reader_pause = 1;
  while (!spacing_reader_idle) env.wait_cycles(1);
  foreach (values[i]) begin
    if (i > 0) begin
      while (env.cycle() < done_cycle + spacing - 2) env.wait_cycles(1);
    end
    if (i + 1 == values.size() && request_part >= 0) begin
      fork
        begin
          env.wait_cycles(2);
          env.sm.vif.test_req[request_part] = 1'b1;
          env.wait_cycles(1);
          env.sm.vif.test_req[request_part] = 1'b0;
        end
      join_none
    end
    spacing_write(values[i], done_cycle);
  end
  spacing_reader_pause = 0;
endtask

// Wait until partition p is held, has stopped and the enforced budget took value
task spacing_wait_held(int unsigned p, int unsigned value);
  bit [31:0] held;
  bit [31:0] counted;
  for (int unsigned polls = 0; polls < 400; polls++) begin
    env.apb.read(blh_top_regs::HELD, held);
    env.apb.read(blh_top_regs::COUNTED, counted);
    if (held[p] && counted[31:16] == value) return;
    env.wait_cycles(4);
  end
  spacing_error($sformatf(
                "partition %0d not held at budget %0d: HELD %h COUNTED %h", p, value, held, counted
                ));
endtask

// Wait until partition p shifts again
task spacing_wait_shifting(int unsigned p);
  for (int unsigned count = 0; count < 4000; count++) begin
    env.wait_cycles(1);
    if (env.part_vif.shift_pulse[p]) begin
      env.wait_cycles(20);
      return;
    end
  end
  spacing_error($sformatf("partition %0d did not shift again after the budget rose", p));
endtask

// Return the last shift pulse of p at or before a cycle, 0 if none
function longint unsigned spacing_last_pulse(int unsigned p, longint unsigned limit);
  spacing_last_pulse = 0;
  foreach (spacing_pulses[p][i])
  if (spacing_pulses[p][i] <= limit) spacing_last_pulse = spacing_pulses[p][i];
endfunction

// Budget lowered, raised and lowered again with the writes one or two round
// trips apart while a run is held, and the counted sum checked (DR-16)
task dr16_budget_spacing();
  int unsigned a = 1;
  int unsigned b = 2;
  int unsigned c = 3;
  int unsigned cost_a = 3;
  int unsigned cost_b = 5;
  int unsigned cost_c = 3;
  int unsigned high = cost_a + cost_b;
  int unsigned low = cost_a + cost_c;
  int unsigned settle;
  blh_top_run run_a;
  blh_top_run run_b;
  blh_top_run run_c;
  bit reached;
  longint unsigned rise;
  longint unsigned lowered;

  env.apb.strict_waits = 1;
  env.sm.ready_percent = 100;
  spacing_parts = '{a, b, c};

  // Costs and priorities: b is the lowest running priority and takes the holds
  for (int unsigned p = 0; p < PARTS; p++) begin
    env.apb.write(blh_top_regs::part_cost(p), 32'h1);
    env.scoreboard.cost[p] = 1;
  end
  env.apb.write(blh_top_regs::part_cost(a), 32'h300 | cost_a);
  env.apb.write(blh_top_regs::part_cost(b), 32'h100 | cost_b);
  env.apb.write(blh_top_regs::part_cost(c), 32'h200 | cost_c);
  env.scoreboard.cost[a] = cost_a;
  env.scoreboard.cost[b] = cost_b;
  env.scoreboard.cost[c] = cost_c;
  spacing_budget_values.push_back('hFFFF);
  begin
    longint unsigned unused;
    spacing_write(high, unused);
  end

  // Long runs at divider 4 on a and b, so a COUNTED read fits between two shift pulses
  run_a = phase_run(a, 4, 80, 10);
  run_b = phase_run(b, 4, 24, 10);
  run_c = phase_run(c, 1, 3, 4);
  foreach (run_a.cfg.pulses[d]) begin
    run_a.cfg.pulses[d] = 1;
    run_b.cfg.pulses[d] = 1;
  end
  run_a.cfg.divider = 4;
  run_b.cfg.divider = 4;
  run_b.cfg.dead_pre = 3;
  run_b.cfg.dead_post = 3;

  // A hold lands within a capture window and a shift period after it reaches the slice
  settle = run_b.cfg.dead_pre + run_b.cfg.dead_post + DOMAINS + 4 + run_b.cfg.divider + 3 +
      2 * ROUND_TRIP + 8;
  env.scoreboard.budget_settle = settle;
  env.scoreboard.budget_check = 1;

  // Start a and b, and program c, which is requested later
  launch(run_a);
  launch(run_b, 0);
  run_c.compute();
  env.program_config(run_c);
  env.program_table(run_c);
  wait_phases('{a, b}, '{PHASE_SHIFT, PHASE_SHIFT}, 100000, reached);
  if (!reached) return;
  spacing_on = 1;
  fork
    spacing_monitor();
    spacing_reader();
  join_none
  blh_top_log::info($sformatf(
                    "budget %0d, costs %0d/%0d/%0d, round trip %0d cycles, settle %0d cycles",
                    high,
                    cost_a,
                    cost_b,
                    cost_c,
                    ROUND_TRIP,
                    settle
                    ));

  // Lower, raise and lower again from a settled hold, then as one chain
  for (int unsigned spacing = ROUND_TRIP; spacing <= 2 * ROUND_TRIP; spacing++) begin
    if (!env.part_vif.clamp[a] || !env.part_vif.quiesce_req[b]) begin
      blh_top_log::error($sformatf("partition %0d or %0d ended before spacing %0d", a, b, spacing));
      break;
    end
    blh_top_log::info($sformatf("spacing %0d cycles from a settled hold", spacing));
    spacing_sequence('{low}, 0);
    spacing_wait_held(b, low);
    spacing_sequence('{high, low}, spacing);
    env.wait_cycles(200);
    spacing_wait_held(b, low);
    spacing_sequence('{high}, 0);
    spacing_wait_shifting(b);

    blh_top_log::info($sformatf("spacing %0d cycles as one chain", spacing));
    spacing_sequence('{low, high, low}, spacing);
    env.wait_cycles(200);
    spacing_wait_held(b, low);
    spacing_sequence('{high}, 0);
    spacing_wait_shifting(b);
  end

  // Request c as the second decrease completes; it must not start while b shifts
  for (int unsigned spacing = ROUND_TRIP; spacing <= 2 * ROUND_TRIP; spacing += ROUND_TRIP) begin
    for (int unsigned chained = 0; chained < 2; chained++) begin
      bit quiesce_seen = 0;
      blh_top_log::info($sformatf(
                        "spacing %0d cycles %s, partition %0d requested with the last write",
                        spacing,
                        chained ? string'("as one chain") : string'("from a settled hold"),
                        c
                        ));
      env.arm(run_c);
      if (chained) begin
        spacing_sequence('{low, high, low}, spacing, c);
      end else begin
        spacing_sequence('{low}, 0);
        spacing_wait_held(b, low);
        spacing_sequence('{high, low}, spacing, c);
      end
      lowered = env.cycle();
      for (int unsigned count = 0; count < 2000 && !quiesce_seen; count++) begin
        env.wait_cycles(1);
        if (env.part_vif.quiesce_req[c]) quiesce_seen = 1;
      end
      rise = env.cycle();
      if (!quiesce_seen) begin
        spacing_error($sformatf("partition %0d never started at budget %0d", c, low));
      end else if (spacing_last_pulse(b, rise + 40) >= rise) begin
        spacing_error($sformatf(
                      "partition %0d started %0d cycles after the decrease while held partition %0d shifted until cycle %0d",
                      c,
                      rise - lowered,
                      b,
                      spacing_last_pulse(
                          b, rise + 40
                      ) - lowered
                      ));
      end
      blh_top_log::info(
          $sformatf("partition %0d quiesce_req %0d cycles after the decrease", c, rise - lowered));
      finish_run(run_c);

      // Let b resume
      spacing_sequence('{high}, 0);
      spacing_wait_shifting(b);
    end
  end

  // Open the budget and let every run end
  env.arm(run_c);
  spacing_sequence('{high + cost_c}, 0, c);
  fork
    finish_run(run_a);
    finish_run(run_b);
    finish_run(run_c);
  join
  spacing_on = 0;
  while (!spacing_reader_idle) env.wait_cycles(1);
  while (spacing_reads.size() > 0) spacing_check_read(spacing_reads.pop_front());
  blh_top_log::info($sformatf(
                    "%0d COUNTED reads checked, %0d with a run shifting across the read, %0d errors",
                    spacing_reads_checked,
                    spacing_reads_binding,
                    spacing_errors
                    ));
  if (spacing_reads_binding == 0) blh_top_log::error("no COUNTED read fell inside a shift period");
  env.scoreboard.budget_check = 0;
endtask
