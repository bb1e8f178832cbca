// Result codes, request classes and late aborts

task dispatch_gaps(output bit handled);
  handled = 1;
  case (name)
    "result_codes": result_codes();
    "fault_interval_bits": fault_interval_bits();
    "source_priorities": source_priorities();
    "request_meets": request_meets();
    "abort_reset_hold": abort_reset_hold();
    "abort_exit_sweep": abort_exit_sweep();
    "abort_reset_expiry": abort_reset_expiry();
    default: handled = 0;
  endcase
endtask

localparam int unsigned GAP_QUIESCE_TIMEOUT = 64;
localparam int unsigned GAP_RESET_TIMEOUT = 60;
localparam int unsigned GAP_TIMER_PERIOD = 64;

// Partitions of the request tests: the one under test, its competitor, and
// a masked partition whose PENDING bit shows a timer expiry
localparam int unsigned MEET_PART = 1;
localparam int unsigned MEET_RIVAL = 2;
localparam int unsigned MEET_WITNESS = 3;
localparam int unsigned MEET_PRIO = 2;
localparam int unsigned MEET_RIVAL_PRIO = 1;
localparam int unsigned MEET_COST = 2;
localparam int unsigned MEET_BUDGET = 3;

localparam int unsigned CLASS_SAFETY = 0;
localparam int unsigned CLASS_SOFTWARE = 1;
localparam int unsigned CLASS_TIMER = 2;

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------

// Wait for one run end and check the result, RESULT and the fault report
task gap_expect_end(int unsigned p, int unsigned result, bit report, string what,
                    int unsigned limit = 20000, int unsigned interval = 0);
  blh_top_done_t done;
  blh_top_report_t item;
  bit seen;
  bit [31:0] word;
  env.wait_done(p, limit, done, seen);
  if (!seen) return;
  blh_top_log::check($sformatf("partition %0d sm_result of %s", p, what), done.result, result);
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  blh_top_log::check($sformatf("partition %0d RESULT of %s", p, what), word[3:0], result);
  env.wait_report(p, report ? 4000 : 200, item, seen);
  if (report && !seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for %s", p, what));
  end else if (report) begin
    blh_top_log::check($sformatf("partition %0d fault code of %s", p, what), item.code, result);
    blh_top_log::check($sformatf("partition %0d fault interval of %s", p, what), item.interval,
                       interval);
  end else if (seen) begin
    blh_top_log::error($sformatf("partition %0d: fault report code %0d for %s", p, item.code, what));
  end
endtask

bit gap_watch_stop;

// Flag any change at a partition that must stay in mission mode, apart from
// quiesce_req when allowed, until gap_watch_stop is set
task gap_watch_mission(int unsigned p, bit quiesce_allowed, string what);
  bit reported = 0;
  while (!gap_watch_stop) begin
    env.wait_cycles(1);
    if (!reported && (env.part_vif.clamp[p] || env.part_vif.scan_en[p] ||
                      env.part_vif.reset_req[p] || env.part_vif.cg_en[p] != '1 ||
                      (!quiesce_allowed && env.part_vif.quiesce_req[p]))) begin
      blh_top_log::error($sformatf(
                         "partition %0d touched by %s: quiesce_req %b clamp %b scan_en %b reset_req %b cg_en %b",
                         p,
                         what,
                         env.part_vif.quiesce_req[p],
                         env.part_vif.clamp[p],
                         env.part_vif.scan_en[p],
                         env.part_vif.reset_req[p],
                         env.part_vif.cg_en[p]
                         ));
      reported = 1;
    end
  end
endtask

// Short BIST run, programmed but not requested
task gap_program(blh_top_run run);
  run.compute();
  env.program_config(run);
  env.program_table(run);
endtask

function void gap_set_fence(int unsigned p, blh_tb_handshake_knobs_t fence);
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  knobs.fence = fence;
  env.part_vif.knobs[p] = knobs;
endfunction

function void gap_set_reset(int unsigned p, blh_tb_handshake_knobs_t reset);
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
  knobs.reset = reset;
  env.part_vif.knobs[p] = knobs;
endfunction

// ---------------------------------------------------------------------------
// Every result code at the done port
// ---------------------------------------------------------------------------

// A request cancelled before admission gives ABORTED and no report
task code_cancelled(int unsigned p);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.sm.request(p);
  env.wait_cycles(8);
  env.sm.abort(p);
  gap_expect_end(p, MODEL_ABORTED, 0, "a cancelled request");
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
endtask

// A cost above the budget is refused before admission with no report
task code_budget(int unsigned p);
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'd101);
  env.scoreboard.cost[p] = 101;
  env.sm.request(p);
  gap_expect_end(p, MODEL_BUDGET, 0, "a cost above the budget");
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'(2 + p % 3));
  env.scoreboard.cost[p] = 2 + p % 3;
endtask

// A wrong EXPECTED_CRC or an illegal setting ends the run at its snapshot
task code_snapshot_error(int unsigned p, bit illegal);
  blh_top_run run = generic_run(p, 1, 1, 1, 4, 0);
  bit [31:0] crc;
  int unsigned expected;
  string what = illegal ? "a ratio code of 3" : "a wrong EXPECTED_CRC";
  if (illegal) run.cfg.ratio_code[0] = 3;
  gap_program(run);
  crc = illegal ? run.expected_crc : ~run.expected_crc;
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), crc);
  expected = run.model.outcome(crc);
  blh_top_log::check($sformatf("model result of %s", what), expected,
                     illegal ? MODEL_CONFIG : MODEL_CRC);
  env.sm.request(p);
  gap_watch_stop = 0;
  fork
    gap_watch_mission(p, 0, what);
    begin
      gap_expect_end(p, expected, 1, what);
      gap_watch_stop = 1;
    end
  join
endtask

// A fence that misbehaves gives QUIESCE_TIMEOUT or ACK_STUCK
task code_fence(int unsigned p, bit stuck);
  blh_tb_handshake_knobs_t fence = HANDSHAKE_DEFAULT;
  blh_top_run run = generic_run(p, 1, 1, 1, 4, 0);
  string what = stuck ? "a quiesce_ack stuck high" : "a quiesce_ack that never rises";
  gap_program(run);
  if (stuck) fence.stuck_high = 1'b1;
  else fence.never_rise = 1'b1;
  gap_set_fence(p, fence);
  env.wait_cycles(8);
  env.sm.request(p);
  gap_watch_stop = 0;
  fork
    gap_watch_mission(p, 1, what);
    begin
      gap_expect_end(p, stuck ? MODEL_ACK_STUCK : MODEL_QUIESCE_TIMEOUT, 1, what);
      gap_watch_stop = 1;
    end
  join
  gap_set_fence(p, HANDSHAKE_DEFAULT);
  env.wait_cycles(20);
endtask

// Pop the interval records of a sample-core run
task gap_drain_sample_records(int unsigned intervals);
  bit [31:0] info;
  int unsigned count = 0;
  forever begin
    env.apb.read(blh_top_regs::FAILLOG_INFO, info);
    if (!info[31] || count > intervals) break;
    if (info[30] || info[27:24] != 0 || info[19:16] >= intervals) begin
      blh_top_log::error($sformatf("sample partition record %0d: FAILLOG_INFO %h", count, info));
    end
    env.apb.write(blh_top_regs::FAILLOG_POP, 32'h1);
    count++;
  end
  if (count > intervals) begin
    blh_top_log::error($sformatf("sample partition run of %0d intervals left %0d records", intervals,
                                 count));
  end
  blh_top_log::info($sformatf("sample partition run left %0d interval records", count));
endtask

// A reset_done that never rises faults the partition, and CMD_RECOVER
// brings it back with RECOVERED
task code_reset_timeout(int unsigned p);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  blh_top_run run = generic_run(p, 1, 2, 2, 4, 0);
  gap_program(run);
  reset.never_rise = 1'b1;
  gap_set_reset(p, reset);
  env.arm(run);
  env.sm.request(p);
  gap_expect_end(p, MODEL_RESET_TIMEOUT, 1, "a reset_done that never rises");
  env.scoreboard.check_complete(p);
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << p, 32'h1 << p, "FAULTED after the timeout");
  if (!env.part_vif.clamp[p] || !env.part_vif.reset_req[p] || !env.part_vif.quiesce_req[p]) begin
    blh_top_log::error($sformatf("partition %0d released its outputs while faulted", p));
  end

  // The sample core's response is not modelled here, so its interval
  // records are only checked for partition and kind
  if (p == 0 && env.part_vif.sample_select) gap_drain_sample_records(run.cfg.intervals);

  // Recover
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  gap_expect_end(p, MODEL_RECOVERED, 1, "CMD_RECOVER");
  env.wait_released(p);
  env.disarm(p);
  env.apb.read_check(blh_top_regs::FAULTED, 0, 32'h1 << p, "FAULTED after CMD_RECOVER");
endtask

task result_codes();
  int unsigned full_parts[2] = '{0, GENERIC_PART};
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, GAP_QUIESCE_TIMEOUT);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 400);

  // Codes 4 to 9, then 2 and 3, on the sample partition and a generic one
  foreach (full_parts[i]) begin
    int unsigned p = full_parts[i];
    blh_top_log::info($sformatf("partition %0d: result codes 4 to 9, 2 and 3", p));
    code_snapshot_error(p, 0);
    code_snapshot_error(p, 1);
    code_fence(p, 0);
    code_reset_timeout(p);
    code_fence(p, 1);
    code_cancelled(p);
    code_budget(p);
  end

  // Codes 4, 9, 2 and 4 again set and clear every result bit of the others
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (p == 0 || p == GENERIC_PART) continue;
    blh_top_log::info($sformatf("partition %0d: result codes 4, 9, 2 and 4", p));
    code_snapshot_error(p, 0);
    code_fence(p, 1);
    code_cancelled(p);
    code_snapshot_error(p, 0);
  end

  // Each partition still passes a run
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, 32'hFFFF);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 32'hFFFF);
  program_and_run(generic_run(GENERIC_PART, 1, 2, 2, 4, 0));
endtask

// ---------------------------------------------------------------------------
// Lowest failing interval on the fault port
// ---------------------------------------------------------------------------

// Reports name intervals 5, 9 and 6, then 0 for a CRC error, so the upper
// bits of sm_fault_interval rise and fall
task fault_interval_bits();
  bit [15:0] failing[3] = '{16'h0020, 16'h0A00, 16'h0440};
  int unsigned lowest[3] = '{5, 9, 6};
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  foreach (failing[i]) begin
    blh_top_run run = generic_run(GENERIC_PART, 12, 2, 2, 6, 0);
    run.golden_flip = failing[i];
    blh_top_log::info($sformatf("run of 12 intervals with goldens %h flipped", failing[i]));
    program_and_run(run);
    blh_top_log::check("model bitmap", run.model.fail_bitmap, failing[i]);
    blh_top_log::check("model lowest failing interval", run.model.lowest_fail(), lowest[i]);
  end
  code_snapshot_error(GENERIC_PART, 0);
endtask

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

  // The same close to the end of a short run
  run = generic_run(MEET_PART, 1, 4, 4, 4, 0);
  gap_program(run);
  meet_time_end(run);
  for (int unsigned lead = 0; lead <= 10; lead++) begin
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
endtask

// ---------------------------------------------------------------------------
// Aborts while the exit waits for reset_done
// ---------------------------------------------------------------------------

// Wait until the exit holds reset_req low because reset_done is still high
task gap_wait_exit_hold(int unsigned p, output bit reached);
  int unsigned steady = 0;
  reached = 0;
  for (int unsigned waited = 0; waited < 40000 && steady < 12; waited++) begin
    env.wait_cycles(1);
    if (env.part_vif.clamp[p] && !env.part_vif.scan_en[p] && !env.part_vif.reset_req[p] &&
        env.part_vif.reset_done[p] && env.part_vif.cg_en[p] == '0 &&
        env.scoreboard.shift_index[p] == env.scoreboard.expected[p].shifts.size()) begin
      steady++;
    end else begin
      steady = 0;
    end
  end
  reached = (steady >= 12);
  if (!reached) blh_top_log::error($sformatf("partition %0d: exit never waited for reset_done", p));
endtask

// An abort while reset_done is still high from before the request. The
// request must not rise until reset_done falls, then the exit completes.
task abort_before_reset_request(int unsigned p);
  blh_top_run run = generic_run(p, 1, 4, 4, 6, 0);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  bit reached;
  gap_program(run);
  env.arm(run);
  env.sm.request(p);

  // Hold reset_done high from mid-run on
  for (int unsigned waited = 0; waited < 20000 && env.scoreboard.shift_index[p] < 6; waited++) begin
    env.wait_cycles(1);
  end
  reset.stuck_high = 1'b1;
  gap_set_reset(p, reset);
  gap_wait_exit_hold(p, reached);
  if (!reached) return;

  // Abort, and check that nothing moves while reset_done stays high
  env.part_vif.cfg_stop[p] = 1'b1;
  env.scoreboard.note_abort(p);
  env.sm.abort(p);
  for (int unsigned waited = 0; waited < 100; waited++) begin
    env.wait_cycles(1);
    if (env.part_vif.reset_req[p] || !env.part_vif.clamp[p] || env.part_vif.scan_en[p] ||
        env.sm.vif.done[p]) begin
      blh_top_log::error($sformatf(
                         "partition %0d moved after the abort with reset_done high: reset_req %b clamp %b scan_en %b done %b",
                         p,
                         env.part_vif.reset_req[p],
                         env.part_vif.clamp[p],
                         env.part_vif.scan_en[p],
                         env.sm.vif.done[p]
                         ));
      break;
    end
  end

  // Let reset_done fall; the exit then runs to its end
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  gap_expect_end(p, MODEL_ABORTED, 1, "an abort while reset_done was high before the request");
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();
endtask

// Run into a reset-done timeout with an abort offset cycles after reset_req
// rose, or none when offset is negative; return the cycles to sm_done
task abort_near_reset_expiry(int unsigned p, int offset, output int unsigned done_after);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  blh_top_done_t done;
  bit seen;
  longint unsigned raised;
  longint unsigned ended = 0;
  string what = (offset < 0) ? "a reset-done timeout" :
      $sformatf("a reset-done timeout with an abort %0d cycles after reset_req", offset);
  done_after = 0;
  gap_program(run);
  reset.never_rise = 1'b1;
  gap_set_reset(p, reset);
  env.arm(run);
  env.sm.request(p);
  for (int unsigned waited = 0; waited < 20000 && !env.part_vif.reset_req[p]; waited++) begin
    env.wait_cycles(1);
  end
  raised = env.cycle();

  // Abort, and note the cycle of sm_done
  fork
    begin
      if (offset > 0) env.wait_cycles(offset - 1);
      if (offset >= 0) env.sm.abort(p);
    end
    begin
      for (int unsigned waited = 0; waited < 4000 && ended == 0; waited++) begin
        env.wait_cycles(1);
        if (env.sm.vif.done[p]) ended = env.cycle();
      end
    end
  join
  done_after = int'(ended - raised);
  gap_expect_end(p, MODEL_RESET_TIMEOUT, 1, what);

  // The faulted partition holds its outputs and gives no further end
  for (int unsigned waited = 0; waited < 60; waited++) begin
    env.wait_cycles(1);
    if (!env.part_vif.clamp[p] || !env.part_vif.reset_req[p] || !env.part_vif.quiesce_req[p] ||
        env.sm.vif.done[p]) begin
      blh_top_log::error($sformatf("partition %0d moved while faulted after %s", p, what));
      break;
    end
  end
  env.apb.read_check(blh_top_regs::FAULTED, 32'h1 << p, 32'h1 << p, {"FAULTED after ", what});
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  gap_expect_end(p, MODEL_RECOVERED, 1, {"CMD_RECOVER after ", what});
  env.wait_released(p);
  env.disarm(p);
  env.check_counters();
endtask

// Run to the end at scan-enable depth 3, abort offset cycles after
// quiesce_req rose when offset is not negative, and return the cycle of the
// last scan_en fall counted from quiesce_req
task abort_at_exit(blh_top_run run, int offset, output int unsigned last_fall);
  int unsigned p = run.partition;
  longint unsigned raised;
  longint unsigned aborted = 0;
  longint unsigned safe = 0;
  bit scan_en_q = 0;
  bit ended = 0;
  string what = (offset < 0) ? "a run at depth 3" :
      $sformatf("an abort %0d cycles after quiesce_req at depth 3", offset);
  last_fall = 0;
  env.arm(run, offset < 0);
  env.sm.request(p);
  for (int unsigned waited = 0; waited < 4000 && !env.part_vif.quiesce_req[p]; waited++) begin
    env.wait_cycles(1);
  end
  raised = env.cycle();

  // Abort at the offset, and note the last scan_en fall and the safe state
  fork
    if (offset >= 0) begin
      while (env.cycle() + 1 < raised + longint'(offset)) env.wait_cycles(1);
      env.part_vif.cfg_stop[p] = 1'b1;
      env.scoreboard.note_abort(p);
      aborted = env.cycle() + 1;
      env.sm.abort(p);
    end
    for (int unsigned waited = 0; waited < 20000 && !ended; waited++) begin
      env.wait_cycles(1);
      if (scan_en_q && !env.part_vif.scan_en[p]) last_fall = int'(env.cycle() - raised);
      scan_en_q = env.part_vif.scan_en[p];
      if (aborted != 0 && safe == 0 && env.part_vif.clamp[p] && env.part_vif.reset_req[p]) begin
        safe = env.cycle();
      end
      ended = env.part_vif.reset_done[p];
    end
  join
  if (offset >= 0) begin
    blh_top_log::info($sformatf("%s: clamp and reset_req %0d cycles after the abort", what,
                                (safe > aborted) ? safe - aborted : 0));
    if (safe == 0 || safe > aborted + 64) begin
      blh_top_log::error({"clamp and reset_req not high within 64 cycles of ", what});
    end
  end
  gap_expect_end(p, (offset < 0) ? run.model.outcome(run.expected_crc) : MODEL_ABORTED, offset >= 0,
                 what);
  env.wait_released(p);
  if (offset < 0) env.scoreboard.check_complete(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();
  env.wait_cycles(20);
endtask

// Aborts swept across the end of the scan and the raising of reset_req, at
// the deepest scan-enable pipeline, where reset_req waits longest
task abort_exit_sweep();
  blh_top_run run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  int unsigned last_fall;
  int unsigned unused;
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  run.cfg.se_depth = 3;
  gap_program(run);
  abort_at_exit(run, -1, last_fall);
  blh_top_log::info($sformatf("scan_en falls for the last time %0d cycles after quiesce_req",
                              last_fall));
  for (int offset = int'(last_fall) - 8; offset <= int'(last_fall) + 6; offset++) begin
    abort_at_exit(run, offset, unused);
  end
endtask

// An abort while reset_done is still high from before the reset request
task abort_reset_hold();
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  abort_before_reset_request(GENERIC_PART);
endtask

// Sweep the abort across the reset-done expiry. The timeout result is kept
// whether the abort comes before or after it, and a recover afterwards ends
// with RECOVERED.
task abort_reset_expiry();
  int unsigned p = GENERIC_PART;
  int unsigned expiry;
  int unsigned unused;
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, GAP_RESET_TIMEOUT);
  abort_near_reset_expiry(p, -1, expiry);
  blh_top_log::info($sformatf("reset_req to sm_done with a timeout of %0d: %0d cycles",
                              GAP_RESET_TIMEOUT, expiry));
  for (int offset = int'(expiry) - 14; offset <= int'(expiry) + 1; offset++) begin
    abort_near_reset_expiry(p, offset, unused);
  end
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 32'hFFFF);
endtask
