// Warm reset across every kind of run end, and short warm-reset pulses

// Run the test named by +TEST when it belongs here
task dispatch_reset_once(output bit handled);
  handled = 1;
  case (name)
    "reset_end_once": reset_end_once('{ONCE_PASS, ONCE_FAIL, ONCE_ABORTED, ONCE_BUDGET});
    "reset_end_once_faults": begin
      reset_end_once('{ONCE_QUIESCE, ONCE_RESET, ONCE_RECOVER, ONCE_CRC, ONCE_CONFIG});
    end
    "reset_end_once_cancels": begin
      reset_end_once('{ONCE_CANCEL, ONCE_CANCEL_BEHIND, ONCE_REFUSAL, ONCE_STUCK_BEFORE,
                     ONCE_STUCK_AFTER});
    end
    "reset_warm_pulses": reset_warm_pulses();
    default: handled = 0;
  endcase
endtask

// Kinds of run end that a directed run produces
localparam int ONCE_PASS = 0;
localparam int ONCE_FAIL = 1;
localparam int ONCE_ABORTED = 2;
localparam int ONCE_BUDGET = 3;
localparam int ONCE_QUIESCE = 4;
localparam int ONCE_RESET = 5;
localparam int ONCE_RECOVER = 6;
localparam int ONCE_CRC = 7;
localparam int ONCE_CONFIG = 8;
localparam int ONCE_CANCEL = 9;
localparam int ONCE_CANCEL_BEHIND = 10;
localparam int ONCE_REFUSAL = 11;
localparam int ONCE_STUCK_BEFORE = 12;
localparam int ONCE_STUCK_AFTER = 13;

// What the safety manager sees of the run end across the reset
localparam int OUTCOME_BEFORE = 0;
localparam int OUTCOME_KEPT = 1;
localparam int OUTCOME_RECOVERED = 2;
localparam int OUTCOME_DROPPED = 3;

// Run state in the first frozen cycle, as the specification defines it
localparam int ONCE_OTHER = 0;
localparam int ONCE_OUT_OF_SERVICE = 1;
localparam int ONCE_RELEASE_WAIT = 2;

// Port events that anchor a run's end
localparam int PORT_RESET_RISE = 0;
localparam int PORT_QUIESCE_RISE = 1;
localparam int PORT_RESET_FALL = 2;
localparam int PORT_MID_SHIFT = 3;
localparam int PORT_QUIESCE_FALL = 4;

localparam int ONCE_PART = int'(GENERIC_PART);
localparam int ONCE_QUIESCE_TIMEOUT = 40;
localparam int ONCE_RESET_TIMEOUT = 40;
localparam int ONCE_TRACE_LIMIT = 20_000;
localparam int ONCE_END_LIMIT = 4000;
localparam int ONCE_QUIET_CYCLES = 40;
localparam int ONCE_ZERO_RESET_OFFSET = 'h14;
localparam int ONCE_BUDGET_VALUE = 200;
localparam int ONCE_LONG_PULSE = 12;
localparam int ONCE_REFUSED_COST = ONCE_BUDGET_VALUE + 1;
localparam int ONCE_CANCEL_LEAD = 8;

// The sweep runs from a round trip before that cycle to a round trip plus
// eight after it
localparam int ONCE_ROUND_TRIP = int'(blh_pkg::CENTRAL_ROUND_TRIP);
localparam int ONCE_SWEEP_AFTER = ONCE_ROUND_TRIP + 8;

blh_top_run once_run;
int unsigned once_result;
int unsigned once_own_result;
int unsigned once_interval;
longint once_done_offset;

// Ends of the reference run: cycles after the anchor, results, and whether
// the scheduler sent them
longint once_end_offsets[$];
int unsigned once_end_results[$];
bit once_end_scheduler[$];
int unsigned once_trace[$];
bit once_trace_port[$];
int unsigned once_outcomes[4];
longint once_done_cycles[$];
int unsigned once_done_results[$];
bit once_watch_on;

function string once_kind_name(int unsigned kind);
  case (kind)
    ONCE_PASS: return "pass";
    ONCE_FAIL: return "fail";
    ONCE_ABORTED: return "aborted";
    ONCE_BUDGET: return "budget";
    ONCE_QUIESCE: return "quiesce timeout";
    ONCE_RESET: return "reset-done timeout";
    ONCE_RECOVER: return "recovered";
    ONCE_CRC: return "CRC error";
    ONCE_CONFIG: return "configuration error";
    ONCE_CANCEL: return "cancel before admission";
    ONCE_CANCEL_BEHIND: return "cancel behind a failing run";
    ONCE_REFUSAL: return "budget refusal";
    ONCE_STUCK_BEFORE: return "ACK_STUCK before the request";
    ONCE_STUCK_AFTER: return "ACK_STUCK after the release";
    default: return "unknown";
  endcase
endfunction

function string once_outcome_name(int unsigned outcome);
  case (outcome)
    OUTCOME_BEFORE: return "sm_done before the reset";
    OUTCOME_KEPT: return "kept end after the thaw";
    OUTCOME_RECOVERED: return "RECOVERED";
    default: return "dropped";
  endcase
endfunction

// Build the run of a kind and its own result
task once_prepare(int unsigned kind);
  int unsigned p = ONCE_PART;
  case (kind)
    ONCE_PASS, ONCE_RESET, ONCE_RECOVER, ONCE_STUCK_AFTER: once_run = phase_run(p, 1, 1, 3);
    ONCE_FAIL: begin
      once_run = phase_run(p, 1, 2, 3);
      once_run.golden_flip[0] = 1'b1;
    end
    ONCE_CANCEL_BEHIND: begin
      once_run = generic_run(p, 1, 2, 2, 4, 0);
      once_run.golden_flip[0] = 1'b1;
    end
    ONCE_ABORTED, ONCE_BUDGET: once_run = phase_run(p, 1, 6, 4);
    ONCE_CONFIG: begin
      once_run = generic_run(p, 1, 1, 1, 4, 0);
      once_run.cfg.ratio_code[0] = 3;
    end
    default: once_run = generic_run(p, 1, 1, 1, 4, 0);
  endcase
  once_run.compute();
  case (kind)
    ONCE_PASS, ONCE_FAIL, ONCE_CANCEL_BEHIND:
    once_result = once_run.model.outcome(once_run.expected_crc);
    ONCE_ABORTED, ONCE_CANCEL: once_result = MODEL_ABORTED;
    ONCE_BUDGET, ONCE_REFUSAL: once_result = MODEL_BUDGET;
    ONCE_QUIESCE: once_result = MODEL_QUIESCE_TIMEOUT;
    ONCE_RESET: once_result = MODEL_RESET_TIMEOUT;
    ONCE_RECOVER: once_result = MODEL_RECOVERED;
    ONCE_CRC: once_result = MODEL_CRC;
    ONCE_STUCK_BEFORE, ONCE_STUCK_AFTER: once_result = MODEL_ACK_STUCK;
    default: once_result = once_run.model.outcome(once_run.expected_crc);
  endcase
  once_interval = (once_result == MODEL_FAIL) ? once_run.model.lowest_fail() : 0;

  // A run in its release wait at the freeze keeps the result it had then,
  // which for a release that sticks is the run's own
  once_own_result = (kind == ONCE_STUCK_AFTER) ? once_run.model.outcome(once_run.expected_crc) :
      once_result;
  if (kind == ONCE_PASS || kind == ONCE_STUCK_AFTER)
    blh_top_log::check("model result of the passing run", once_own_result, MODEL_PASS);
  if (kind == ONCE_FAIL || kind == ONCE_CANCEL_BEHIND)
    blh_top_log::check("model result of the failing run", once_result, MODEL_FAIL);
  if (kind == ONCE_CONFIG)
    blh_top_log::check("model result of ratio code 3", once_result, MODEL_CONFIG);

  // List the ends, the cancel behind the failing run after the run's own
  once_end_results.delete();
  once_end_results.push_back(once_result);
  if (kind == ONCE_CANCEL_BEHIND) once_end_results.push_back(MODEL_ABORTED);
  once_end_scheduler.delete();
  foreach (once_end_results[i]) once_end_scheduler.push_back(once_from_scheduler(kind, i));
endtask

// Set the partition's handshakes. A fence that never answers gives the
// quiesce timeout, and a reset that never answers the reset timeout. An
// acknowledge that is high from the start gives ACK_STUCK before the
// request, and one that never falls gives ACK_STUCK after the release.
function void once_handshakes(int unsigned kind, bit reset_stuck);
  blh_tb_part_knobs_t knobs;
  set_handshakes(ONCE_PART, 2, 5, 2, 2, reset_stuck);
  knobs = env.part_vif.knobs[ONCE_PART];
  knobs.fence.never_rise = (kind == ONCE_QUIESCE);
  knobs.fence.stuck_high = (kind == ONCE_STUCK_BEFORE);
  knobs.fence.never_fall = (kind == ONCE_STUCK_AFTER);
  env.part_vif.knobs[ONCE_PART] = knobs;
endfunction

// Let a stuck acknowledge fall
function void once_unstick();
  blh_tb_part_knobs_t knobs = env.part_vif.knobs[ONCE_PART];
  knobs.fence.stuck_high = 1'b0;
  knobs.fence.never_fall = 1'b0;
  env.part_vif.knobs[ONCE_PART] = knobs;
endfunction

// Scheduler ends never reach the partition: cancels, refusals and snapshot errors
function bit once_from_scheduler(int unsigned kind, int unsigned index);
  return kind inside {ONCE_CRC, ONCE_CONFIG, ONCE_CANCEL, ONCE_REFUSAL} ||
      (kind == ONCE_CANCEL_BEHIND && index == 1);
endfunction

// A run that was admitted and did not pass owes a report, a request that
// ended before admission does not
function bit once_owes_report(int unsigned index, int unsigned result);
  return result != MODEL_PASS &&
      !(once_end_scheduler[index] && result inside {MODEL_ABORTED, MODEL_BUDGET});
endfunction

// Kinds whose anchor is a safety-manager input that the sweep may place
// after rst_n has fallen
function bit once_placed(int unsigned kind);
  return kind inside {ONCE_CANCEL, ONCE_REFUSAL};
endfunction

// Program what a warm reset cleared. The interval table survives the reset,
// and the window words from ATE on reset to 0, so only the others are written.
task once_program(int unsigned kind, bit with_table);
  int unsigned p = ONCE_PART;
  int unsigned offsets[$];
  bit [31:0] crc = (kind == ONCE_CRC) ? ~once_run.expected_crc : once_run.expected_crc;
  env.apb.write(blh_top_regs::BUDGET, ONCE_BUDGET_VALUE);
  env.scoreboard.budget_write(ONCE_BUDGET_VALUE);
  if (kind == ONCE_REFUSAL) ends_write_cost(p, ONCE_REFUSED_COST);
  else env.apb.write(blh_top_regs::part_cost(p), 32'h100 | env.scoreboard.cost[p]);
  once_run.cfg.reg_offsets(offsets);
  foreach (offsets[i]) begin
    bit [31:0] word = once_run.cfg.reg_word(offsets[i]);
    if (offsets[i] >= ONCE_ZERO_RESET_OFFSET && word == 0) continue;
    env.apb.write(blh_top_regs::window(p, offsets[i]), word);
  end
  if (with_table) foreach (once_run.entries[k]) env.write_entry(p, k, once_run.entries[k]);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), crc);
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, ONCE_QUIESCE_TIMEOUT);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, ONCE_RESET_TIMEOUT);
endtask

// Wait for a port condition of the partition and return its cycle
task once_wait_port(string what, int unsigned which, output longint at);
  int unsigned p = ONCE_PART;
  at = -1;
  for (int unsigned waited = 0; waited < ONCE_TRACE_LIMIT; waited++) begin
    bit hit;
    case (which)
      PORT_RESET_RISE: hit = env.part_vif.reset_req[p];
      PORT_QUIESCE_RISE: hit = env.part_vif.quiesce_req[p];
      PORT_RESET_FALL: hit = !env.part_vif.reset_req[p];
      PORT_QUIESCE_FALL: hit = !env.part_vif.quiesce_req[p];
      default: hit = in_phase(p, PHASE_SHIFT);
    endcase
    if (hit) begin
      at = longint'(env.cycle());
      return;
    end
    env.wait_cycles(1);
  end
  blh_top_log::error($sformatf("partition %0d: %s never came", p, what));
endtask

// Fault the partition with a reset-done timeout and take that end
task once_fault();
  int unsigned p = ONCE_PART;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  once_handshakes(ONCE_RESET, 1);
  env.arm(once_run, 0);
  env.sm.request(p);
  env.wait_done(p, ONCE_END_LIMIT, done, seen);
  if (seen)
    blh_top_log::check("result of the run that faults the partition", done.result,
                       MODEL_RESET_TIMEOUT);
  env.wait_report(p, ONCE_END_LIMIT, report, seen);
  if (!seen) blh_top_log::error("no fault report for the run that faults the partition");
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  once_handshakes(ONCE_RECOVER, 0);
endtask

// Wait for the falling edge in a reference cycle, so that every placed
// input meets the same phase
task once_align();
  for (int unsigned waited = 0; waited < 8 && !env.part_vif.phase_ref; waited++) begin
    env.wait_cycles(1);
  end
  if (!env.part_vif.phase_ref) blh_top_log::error("phase_ref never came");
endtask

// Leave a request pending for a cancel, passed over by UPDATE_MASK
task once_setup(int unsigned kind);
  if (kind != ONCE_CANCEL) return;
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << ONCE_PART);
  env.sm.request(ONCE_PART);
  env.wait_cycles(ONCE_CANCEL_LEAD);
endtask

// Raise the abort of a cancel, or the request of the other kinds, for the
// cycle that ends at the next rising edge
task once_input(int unsigned kind);
  if (kind inside {ONCE_CANCEL, ONCE_CANCEL_BEHIND}) env.sm.vif.abort[ONCE_PART] = 1'b1;
  else env.sm.vif.test_req[ONCE_PART] = 1'b1;
  env.wait_cycles(1);
  env.sm.vif.abort[ONCE_PART] = 1'b0;
  env.sm.vif.test_req[ONCE_PART] = 1'b0;
endtask

// Start the run and return the port event from which its end has a fixed
// distance. A placed input is the anchor itself, counted from the edge that
// samples it.
task once_start(int unsigned kind, output longint anchor);
  int unsigned p = ONCE_PART;
  longint unused;
  once_handshakes(kind, kind == ONCE_RESET);
  case (kind)
    ONCE_CRC, ONCE_CONFIG: begin
      env.sm.request(p);
      anchor = longint'(env.cycle());
    end
    ONCE_CANCEL, ONCE_REFUSAL, ONCE_STUCK_BEFORE: begin
      once_setup(kind);
      once_align();
      once_input(kind);
      anchor = longint'(env.cycle());
    end
    ONCE_CANCEL_BEHIND: begin
      // Hold the run's report back, so the request behind it cannot be admitted
      env.sm.ready_percent = 0;
      env.arm(once_run, 0);
      env.sm.request(p);
      ends_wait_scan(p);
      env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
      once_wait_port("reset_req", PORT_RESET_RISE, anchor);
    end
    ONCE_STUCK_AFTER: begin
      env.arm(once_run, 0);
      env.sm.request(p);
      once_wait_port("quiesce_req", PORT_QUIESCE_RISE, unused);
      once_wait_port("quiesce_req fall", PORT_QUIESCE_FALL, anchor);
    end
    ONCE_RECOVER: begin
      // The recover's start waits for a reference cycle, so its end is timed
      // from the fall of reset_req
      once_fault();
      env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
      once_wait_port("reset_req fall", PORT_RESET_FALL, anchor);
    end
    ONCE_QUIESCE: begin
      env.sm.request(p);
      once_wait_port("quiesce_req", PORT_QUIESCE_RISE, anchor);
    end
    ONCE_ABORTED, ONCE_BUDGET: begin
      env.arm(once_run, 0);
      env.sm.request(p);
      once_wait_port("mid-shift", PORT_MID_SHIFT, unused);
      env.part_vif.cfg_stop[p] = 1'b1;
      if (kind == ONCE_ABORTED) begin
        env.scoreboard.note_abort(p);
        env.sm.abort(p);
      end else begin
        // A budget below the run's own cost holds the run and ends it through
        // the abort exit, so its shifts go on until the hold lands
        env.apb.write(blh_top_regs::BUDGET, env.scoreboard.cost[p] - 1);
        env.scoreboard.budget_write(env.scoreboard.cost[p] - 1);
      end
      once_wait_port("reset_req", PORT_RESET_RISE, anchor);
    end
    default: begin
      env.arm(once_run, 0);
      env.sm.request(p);
      once_wait_port("reset_req", PORT_RESET_RISE, anchor);
    end
  endcase
endtask

// Record every sm_done of the partition with its cycle
task once_watch();
  while (once_watch_on) begin
    env.wait_cycles(1);
    if (env.sm.vif.done[ONCE_PART]) begin
      once_done_cycles.push_back(longint'(env.cycle()));
      once_done_results.push_back(env.sm.vif.result[ONCE_PART]);
    end
  end
endtask

// Take the report of an end and check its code and interval
task once_check_report(int unsigned code, int unsigned interval, string what);
  blh_top_report_t report;
  bit seen;
  env.wait_report(ONCE_PART, ONCE_END_LIMIT, report, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("%s: no fault report for result %0d", what, code));
    return;
  end
  blh_top_log::check({what, ": fault code"}, report.code, code);
  blh_top_log::check({what, ": fault interval"}, report.interval, interval);
endtask

// Bring a faulted partition back with CMD_RECOVER
task once_recover_if_faulted(string what);
  int unsigned p = ONCE_PART;
  bit [31:0] faulted;
  blh_top_done_t done;
  bit seen;
  env.apb.read(blh_top_regs::FAULTED, faulted);
  if (!faulted[p]) return;
  once_handshakes(ONCE_RECOVER, 0);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  env.wait_done(p, ONCE_END_LIMIT, done, seen);
  if (seen) blh_top_log::check({what, ": result of CMD_RECOVER"}, done.result, MODEL_RECOVERED);
  once_check_report(MODEL_RECOVERED, 0, {what, ", CMD_RECOVER"});
  env.wait_released(p);
endtask

// Check that nothing more of the partition comes, and leave it idle
task once_quiet(string what);
  int unsigned p = ONCE_PART;
  blh_top_done_t done;
  blh_top_report_t report;
  env.wait_cycles(ONCE_QUIET_CYCLES);
  forever begin
    if (!env.sm.take_done(p, done)) break;
    blh_top_log::error($sformatf("%s: a further sm_done with result %0d", what, done.result));
  end
  forever begin
    if (!env.sm.take_report(p, report)) break;
    blh_top_log::error($sformatf("%s: a further fault report with code %0d", what, report.code));
  end
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.apb.read_check(blh_top_regs::FAULTED, 0, 32'h1 << p, {"FAULTED after ", what});
  env.apb.read_check(blh_top_regs::RUNNING, 0, 32'h1 << p, {"RUNNING after ", what});
endtask

// Note the run's state in this cycle: out of service while clamp is high or
// quiesce_req is still high after clamp fell, then in its release wait
function void once_trace_state(ref bit clamped);
  int unsigned p = ONCE_PART;
  clamped |= env.part_vif.clamp[p];
  if (env.part_vif.clamp[p] || (clamped && env.part_vif.quiesce_req[p])) begin
    once_trace.push_back(ONCE_OUT_OF_SERVICE);
  end else if (clamped) begin
    once_trace.push_back(ONCE_RELEASE_WAIT);
  end else begin
    once_trace.push_back(ONCE_OTHER);
  end
  once_trace_port.push_back(port_out_of_service(p));
endfunction

// Undo what a kind left at the partition and the scheduler
task once_cleanup(int unsigned kind);
  once_unstick();
  env.sm.ready_percent = 100;
  if (kind == ONCE_CANCEL) env.apb.write(blh_top_regs::UPDATE_MASK, 0);
endtask

// Run without a reset and note the ends' distances from the anchor and
// whether the partition is out of service in each cycle
task once_reference(int unsigned kind, output longint offsets[$]);
  int unsigned p = ONCE_PART;
  int unsigned count = once_end_results.size();
  longint anchor;
  blh_top_done_t done;
  bit clamped;
  string what = {"reference ", once_kind_name(kind)};
  offsets.delete();
  env.sm.dones.delete();
  env.sm.reports.delete();
  once_program(kind, 1);
  once_start(kind, anchor);
  once_trace.delete();
  once_trace_port.delete();

  // A release that sticks is anchored after clamp has fallen
  clamped = (kind == ONCE_STUCK_AFTER);
  for (int unsigned waited = 0; waited < ONCE_TRACE_LIMIT && offsets.size() < count; waited++) begin
    once_trace_state(clamped);
    if (env.sm.vif.done[p]) begin
      offsets.push_back(longint'(env.cycle()) - anchor);

      // Abort in the cycle of the failing run's sm_done
      if (kind == ONCE_CANCEL_BEHIND && offsets.size() == 1) begin
        once_input(kind);
        continue;
      end
    end
    if (offsets.size() < count) env.wait_cycles(1);
  end
  repeat (ONCE_SWEEP_AFTER + 8) begin
    env.wait_cycles(1);
    once_trace_state(clamped);
  end
  begin
    string states = "";
    foreach (once_trace[i]) states = {states, $sformatf("%0d", once_trace[i])};
    blh_top_log::info({what, ": out of service (1) and release wait (2) ", states});
  end

  // Place an expiry's end by the Timeouts rule, from the port change that anchors it
  if (kind inside {ONCE_QUIESCE, ONCE_RESET, ONCE_STUCK_AFTER}) begin
    check_expiry(what, (anchor < 0) ? 0 : longint'(anchor),
                 (offsets.size() == 0 || anchor < 0) ? 0 : longint'(anchor + offsets[0]),
                 (kind == ONCE_RESET) ? ONCE_RESET_TIMEOUT : ONCE_QUIESCE_TIMEOUT);
  end

  // Check the ends in their order, then their reports
  for (int unsigned i = 0; i < count; i++) begin
    if (!env.sm.take_done(p, done)) begin
      blh_top_log::error($sformatf("%s: no sm_done for end %0d", what, i));
    end else begin
      blh_top_log::check($sformatf("%s: sm_result of end %0d", what, i), done.result,
                         once_end_results[i]);
    end
  end
  env.sm.ready_percent = 100;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned result = once_end_results[i];
    if (once_owes_report(i, result)) begin
      once_check_report(result, (result == MODEL_FAIL) ? once_interval : 0, what);
    end
  end
  once_cleanup(kind);
  if (kind == ONCE_CANCEL_BEHIND) drain_fail_log();
  once_recover_if_faulted(what);
  env.wait_released(p);
  once_quiet(what);
endtask

// Edge that samples the input an end needs: the placed input, which is the
// anchor, or the abort in the cycle of the failing run's sm_done
function longint once_input_edge(int unsigned kind, longint fall_offset);
  if (kind == ONCE_CANCEL_BEHIND) return once_end_offsets[0] - fall_offset + 1;
  return -fall_offset;
endfunction

function bit once_needs_input(int unsigned kind, int unsigned index);
  return once_placed(kind) || (kind == ONCE_CANCEL_BEHIND && index == 1);
endfunction

// Outcome that the specification gives for one end when rst_n falls
// fall_offset cycles after the anchor. Edge k ends the cycle of the end's
// sm_done without the reset. An input sampled after edge 5 + S is lost, one
// sampled up to it acts as usual until the internal reset, a scheduler end
// after edge 5 + S is dropped, and the first frozen cycle decides an end that
// had not left the sequencer.
function int unsigned once_expect_end(int unsigned kind, int unsigned index, longint fall_offset,
                                      output int unsigned result);
  longint freeze = fall_offset + WARM_FREEZE_EDGE;
  longint edge_k = once_end_offsets[index] - fall_offset + 1;
  int unsigned state = (freeze >= 0 && freeze < once_trace.size()) ? once_trace[freeze] : 0;
  result = once_end_results[index];
  if (once_needs_input(kind, index) && once_input_edge(kind, fall_offset) > WARM_RESET_EDGE)
    return OUTCOME_DROPPED;
  if (edge_k <= WARM_RESET_EDGE) return OUTCOME_BEFORE;
  if (once_end_scheduler[index]) return OUTCOME_DROPPED;
  if (edge_k <= WARM_KEPT_LAST_EDGE) return OUTCOME_KEPT;
  case (state)
    ONCE_OUT_OF_SERVICE: begin
      result = MODEL_RECOVERED;
      return OUTCOME_RECOVERED;
    end
    ONCE_RELEASE_WAIT: begin
      result = once_own_result;
      return OUTCOME_KEPT;
    end
    default: return OUTCOME_DROPPED;
  endcase
endfunction

bit once_input_done;

// Raise a kind's input at the falling edge of a given cycle
task once_input_at(int unsigned kind, longint at);
  while (longint'(env.cycle()) < at) env.wait_cycles(1);
  once_input(kind);
  once_input_done = 1;
endtask

// Assert rst_n for width cycles with its fall placed by the sweep offset,
// and check the one outcome that the specification gives for every end
task once_point(int unsigned kind, int offset, int unsigned width);
  int unsigned p = ONCE_PART;
  int unsigned count = once_end_results.size();
  longint fall_offset = once_done_offset - WARM_END_LENGTH + offset - WARM_RESET_EDGE;
  longint freeze = fall_offset + WARM_FREEZE_EDGE;
  longint edge_high = warm_edge_high(width);
  longint anchor;
  longint fall;
  int unsigned outcomes[$];
  int unsigned results[$];
  int unsigned shown = 0;
  int last = -1;
  bit recovered = 0;
  bit out_of_service;
  bit faulted;
  bit abort_sent;
  bit [31:0] word;
  string expected = "";
  string what = $sformatf(
      "%s, rst_n of %0d cycles, first sm_done due at edge %0d",
      once_kind_name(
          kind
      ),
      width,
      once_done_offset - fall_offset + 1
  );

  // Work out every end's outcome
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned result;
    int unsigned outcome = once_expect_end(kind, i, fall_offset, result);
    outcomes.push_back(outcome);
    results.push_back(result);
    once_outcomes[outcome]++;
    if (outcome != OUTCOME_DROPPED) begin
      shown++;
      last = i;
    end
    if (outcome == OUTCOME_RECOVERED) recovered = 1;
    if (i > 0) expected = {expected, ", then "};
    expected = {expected, once_outcome_name(outcome)};
    if (outcome != OUTCOME_DROPPED) expected = {expected, $sformatf(" with result %0d", result)};
  end
  out_of_service = (freeze >= 0 && freeze < once_trace_port.size()) ? once_trace_port[freeze] : 0;

  // A reset-done timeout that has left the sequencer leaves the partition faulted
  faulted = (kind == ONCE_RESET) && outcomes[0] != OUTCOME_RECOVERED;

  // The abort behind the failing run is sent only where the reset drops it
  // or it comes before the reset, because after the reset nothing is pending
  abort_sent = (kind == ONCE_CANCEL_BEHIND) && once_input_edge(kind, fall_offset) <= edge_high + 2;
  if (kind == ONCE_CANCEL_BEHIND && !abort_sent) expected = {expected, ", no abort sent"};
  blh_top_log::info($sformatf("%s: expect %s", what, expected));

  // Start the run, or place the input
  env.sm.dones.delete();
  env.sm.reports.delete();
  once_program(kind, 0);
  once_input_done = 1;
  if (once_placed(kind)) begin
    longint lead = (fall_offset < 0) ? -fall_offset : 0;
    once_handshakes(kind, 0);
    once_setup(kind);
    once_align();
    anchor = longint'(env.cycle()) + 4 * (2 + lead / 4) + 1;
    once_input_done = 0;
    fork
      once_input_at(kind, anchor - 1);
    join_none
  end else begin
    once_start(kind, anchor);
  end
  once_done_cycles.delete();
  once_done_results.delete();
  once_watch_on = 1;
  fork
    once_watch();
  join_none
  if (longint'(env.cycle()) > anchor + fall_offset) begin
    blh_top_log::error($sformatf("%s: rst_n would fall before the anchor", what));
    once_watch_on = 0;
    return;
  end
  if (abort_sent) begin
    once_input_done = 0;
    fork
      once_input_at(kind, anchor + once_end_offsets[0]);
    join_none
  end
  while (longint'(env.cycle()) < anchor + fall_offset) env.wait_cycles(1);

  // Place rst_n on the cycle
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  expect_recover[p] = out_of_service && !faulted;
  expect_faulted[p] = out_of_service && faulted;
  warm_assert(1);
  fall = longint'(warm_fall);
  // Let reset_done return only once the guard has frozen, so the sequencer
  // never sees it before the freeze and the reference run's timeout holds
  if (kind == ONCE_RESET) begin
    fork
      begin
        env.wait_cycles(WARM_FREEZE_EDGE);
        once_handshakes(ONCE_RECOVER, 0);
      end
    join_none
  end
  env.wait_cycles(width);
  warm_release();
  wait (freeze_watch_done);
  wait (once_input_done);
  env.sm.ready_percent = 100;

  // Take the ends and their reports
  if (recovered) check_recovery(p, ONCE_END_LIMIT);
  if (shown == 0) begin
    env.wait_cycles(2 * ONCE_QUIET_CYCLES);
  end else begin
    repeat (ONCE_END_LIMIT) begin
      if (once_done_cycles.size() >= shown) break;
      env.wait_cycles(1);
    end
    foreach (outcomes[i]) begin
      if (outcomes[i] inside {OUTCOME_BEFORE, OUTCOME_KEPT} && once_owes_report(i, results[i]))
        once_check_report(results[i], (results[i] == MODEL_FAIL) ? once_interval : 0, what);
    end
  end
  env.wait_cycles(ONCE_QUIET_CYCLES);
  once_watch_on = 0;
  env.wait_cycles(1);

  // Drop the agent's copies of the ends that the watch has taken
  forever begin
    blh_top_done_t done;
    if (!env.sm.take_done(p, done)) break;
  end

  // Check the count, order, results and cycles of the ends
  if (once_done_cycles.size() != shown) begin
    blh_top_log::error(
        $sformatf(
        "%s: %0d sm_done, expected %0d (%s)", what, once_done_cycles.size(), shown, expected));
  end else begin
    int unsigned seen = 0;
    foreach (outcomes[i]) begin
      string end_what;
      if (outcomes[i] == OUTCOME_DROPPED) continue;
      end_what = (count > 1) ? $sformatf("%s, end %0d", what, i) : what;
      if (outcomes[i] == OUTCOME_BEFORE) begin
        blh_top_log::check({end_what, ": sm_result"}, once_done_results[seen], results[i]);
        blh_top_log::check({end_what, ": sm_done cycle after the anchor"},
                           once_done_cycles[seen] - anchor, once_end_offsets[i]);
      end else if (outcomes[i] == OUTCOME_KEPT) begin
        blh_top_log::check({end_what, ": sm_result of the kept end"}, once_done_results[seen],
                           results[i]);
        blh_top_log::check({end_what, ": kept sm_done, cycles after rst_n fell"},
                           once_done_cycles[seen] - fall, edge_high + WARM_KEPT_AFTER_HIGH - 1);
      end else begin
        blh_top_log::check({end_what, ": sm_result of the recovery"}, once_done_results[seen],
                           results[i]);
      end
      seen++;
    end
  end

  // Check RESULT, which the reset clears and a kept end sets again
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  if (last >= 0 && outcomes[last] == OUTCOME_KEPT) begin
    blh_top_log::check({what, ": RESULT.result"}, word[3:0], results[last]);
    blh_top_log::check({what, ": RESULT.bitmap"}, word[31:16],
                       (results[last] == MODEL_FAIL) ? once_run.model.fail_bitmap : 0);
  end else if (last >= 0 && outcomes[last] == OUTCOME_RECOVERED) begin
    blh_top_log::check({what, ": RESULT.result"}, word[3:0], MODEL_RECOVERED);
  end else begin
    blh_top_log::check({what, ": RESULT.result"}, word[3:0], MODEL_NONE);
  end
  once_cleanup(kind);
  once_recover_if_faulted(what);
  env.wait_released(p);
  once_quiet(what);
endtask

// rst_n swept across the ends of each kind, one cycle and long. A placed
// input is swept from edge 6 + S of the reset, the last at which every
// pulse loses it, and a cancel behind a run until it too shows before the
// reset.
task reset_end_once(int unsigned kinds[$]);
  int unsigned cost;
  longint repeated[$];
  watchdog_cycles = 4_000_000;
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  program_globals(ONCE_BUDGET_VALUE);
  cost = env.scoreboard.cost[ONCE_PART];
  foreach (kinds[i]) begin
    int unsigned kind = kinds[i];
    int first;
    int at_anchor;
    int final_offset;
    string ends = "";
    once_prepare(kind);
    once_outcomes = '{0, 0, 0, 0};

    // Find the ends twice without a reset
    once_reference(kind, once_end_offsets);
    once_reference(kind, repeated);
    if (once_end_offsets.size() == 0) begin
      blh_top_log::error($sformatf("%s: the reference run has no end", once_kind_name(kind)));
      continue;
    end
    foreach (once_end_offsets[j]) begin
      blh_top_log::check(
          $sformatf("%s: cycles from the anchor to sm_done %0d, repeated", once_kind_name(kind), j),
          (j < repeated.size()) ? repeated[j] : -1, once_end_offsets[j]);
      if (j > 0) ends = {ends, " and "};
      ends = {ends, $sformatf("%0d", once_end_offsets[j])};
    end
    once_done_offset = once_end_offsets[0];
    blh_top_log::info($sformatf("%s: sm_done %s cycles after the anchor", once_kind_name(kind), ends
                      ));

    // Sweep the reset across the ends
    first = once_placed(kind) ? WARM_END_LENGTH - int'(once_done_offset) - 1 :
        -int'(ONCE_ROUND_TRIP);

    // Let rst_n fall no earlier than the anchor, which the run's start
    // waits for. At many reach stages the first point reaches back past it.
    at_anchor = WARM_END_LENGTH + WARM_RESET_EDGE - int'(once_done_offset);
    if (!once_placed(kind) && first < at_anchor) begin
      first = at_anchor;
      blh_top_log::info($sformatf("%s: sweep starts at the anchor", once_kind_name(kind)));
    end
    final_offset = int'(ONCE_SWEEP_AFTER) +
        int'(once_end_offsets[once_end_offsets.size()-1] - once_done_offset);
    for (int unsigned pulse = 0; pulse < 2; pulse++) begin
      int unsigned width = (pulse == 0) ? 1 : ONCE_LONG_PULSE;
      for (int offset = first; offset <= final_offset; offset++) once_point(kind, offset, width);
    end
    blh_top_log::info($sformatf(
                      "%s: %0d ends before the reset, %0d kept, %0d recovered, %0d dropped",
                      once_kind_name(
                          kind
                      ),
                      once_outcomes[OUTCOME_BEFORE],
                      once_outcomes[OUTCOME_KEPT],
                      once_outcomes[OUTCOME_RECOVERED],
                      once_outcomes[OUTCOME_DROPPED]
                      ));
    if (kind == ONCE_REFUSAL) ends_write_cost(ONCE_PART, cost);
  end
  set_handshakes(ONCE_PART);
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// Short warm-reset pulses
// ---------------------------------------------------------------------------

// Pulse widths: one and two cycles, the 3 + S cycles up to the freeze, the
// two more up to the internal reset, and a long one
localparam int PULSE_WIDTHS[5] = '{1, 2, WARM_FREEZE_EDGE, WARM_RESET_EDGE, 20};

// A read that the freeze held has PREADY two cycles after the first
// unfrozen cycle takes it
localparam int PULSE_THAW_AFTER_EDGE = WARM_THAW_AFTER_HIGH;
localparam int PULSE_HELD_READY = PULSE_THAW_AFTER_EDGE + 2;

// A request counts from edge H' + 3, set after edge H' + 2
localparam int PULSE_FIRST_REQUEST_EDGE = 2;

bit pulse_apb_on;
bit pulse_apb_running;
int unsigned pulse_apb_rounds;

// Register traffic on APB until told to stop
task pulse_apb_traffic();
  pulse_apb_running = 1;
  while (pulse_apb_on) begin
    bit [31:0] value = $urandom & 32'hFF_FFFF;
    bit [31:0] word;
    env.apb.write(REG_RERUN_LIMIT, value);
    env.apb.read(REG_RERUN_LIMIT, word);
    if (word != value) blh_top_log::error($sformatf("RERUN_LIMIT %h, written %h", word, value));
    pulse_apb_rounds++;
  end
  pulse_apb_running = 0;
endtask

// Runs in several states: a mid-shift, b waiting for a slow reset_done, c
// waiting for a slow quiesce_ack, with APB and TAP traffic
task pulse_traffic(int unsigned a, int unsigned b, int unsigned c);
  bit reached;
  program_globals(200);
  set_handshakes(b, 2, 2, 300, 2);
  set_handshakes(c, 3000, 2);
  launch(phase_run(b, 1, 2, 4));
  launch(phase_run(c, 1, 2, 4));
  launch(phase_run(a, 2, 12, 5));
  background_on = 1;
  fork
    tap_traffic();
  join_none
  pulse_apb_on = 1;
  fork
    pulse_apb_traffic();
  join_none
  wait_phases('{a, b, c}, '{PHASE_SHIFT, PHASE_RESET_WAIT, PHASE_QUIESCE}, 100000, reached);

  // Free the APB port for the accesses that the test places itself
  pulse_apb_on = 0;
  while (pulse_apb_running) env.wait_cycles(1);
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[a] = 1'b1;
  expect_recover[b] = 1'b1;
  expect_scan_state = '0;
  expect_scan_state[a] = 1'b1;
endtask

// Follow every run of the round to its end after the reset
task pulse_settle(int unsigned a, int unsigned b, int unsigned c, string what);
  background_on = 0;
  while (tap_traffic_running) env.wait_cycles(1);
  fork
    check_recovery(a);
    check_recovery(b);
  join
  env.disarm(c);
  env.part_vif.cfg_stop[c] = 1'b0;
  set_handshakes(b);
  set_handshakes(c);
  env.wait_released(c, 2000);
  check_no_done(c, {"for the run dropped in its quiesce wait, ", what});
endtask

// Take the CRC end of a request that the reset left with an unprogrammed window
task pulse_check_request(int unsigned p, string what);
  blh_top_done_t done;
  bit seen;
  env.wait_done(p, ONCE_END_LIMIT, done, seen);
  if (seen) blh_top_log::check({what, ": result"}, done.result, MODEL_CRC);
  once_check_report_of(p, MODEL_CRC, what);
endtask

task once_check_report_of(int unsigned p, int unsigned code, string what);
  blh_top_report_t report;
  bit seen;
  env.wait_report(p, ONCE_END_LIMIT, report, seen);
  if (!seen) blh_top_log::error($sformatf("%s: no fault report for result %0d", what, code));
  else blh_top_log::check({what, ": fault code"}, report.code, code);
endtask

// rst_n pulses of each width in mid-traffic. The first pulse of a width
// holds an APB read from the freeze to the thaw, which times the thaw; the
// second is followed by an APB read and a safety-manager request in the
// first cycle after the thaw.
task reset_warm_pulses();
  int unsigned a = 1;
  int unsigned b = 2;
  int unsigned c = 3;
  int unsigned q = 0;
  watchdog_cycles = 2_000_000;
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  env.tap.reset();
  for (int unsigned i = 0; i < $size(PULSE_WIDTHS); i++) begin
    int width = PULSE_WIDTHS[i];
    longint edge_high = warm_edge_high(width);
    longint fall;
    longint ready_at = -1;
    bit [31:0] rdata;
    bit error;
    string what = $sformatf("rst_n of %0d cycles", width);

    // Hold a read from the first frozen cycle and time the thaw by its PREADY
    blh_top_log::info($sformatf("%s: edge H' is %0d, a held read times the thaw", what, edge_high));
    pulse_traffic(a, b, c);
    warm_assert();
    fall = longint'(warm_fall);
    fork
      begin
        env.wait_cycles(WARM_FREEZE_EDGE + 1);
        env.apb.transfer(0, blh_top_regs::ID, 0, 0, rdata, error, 0, 1);
        ready_at = longint'(env.cycle()) - 1;
      end
      begin
        env.wait_cycles(width);
        warm_release();
      end
    join
    wait (freeze_watch_done);
    blh_top_log::check({what, ": held read data"}, rdata, 32'h424C_0100);
    blh_top_log::check({what, ": held read PSLVERR"}, error, 0);
    blh_top_log::info($sformatf(
                      "%s: held read PREADY %0d cycles after rst_n fell, %0d after it rose",
                      what,
                      ready_at - fall,
                      ready_at - fall - width
                      ));
    blh_top_log::check({what, ": held read PREADY, cycles after rst_n fell"}, ready_at - fall,
                       edge_high + PULSE_HELD_READY);
    pulse_settle(a, b, c, what);

    // Access the block in the first cycle after the thaw. A request at edge
    // H' + 2 is lost, and one at the first unfrozen cycle is taken.
    blh_top_log::info($sformatf("%s: APB read and request in the first cycle after the thaw", what
                      ));
    pulse_traffic(a, b, c);
    warm_assert();
    fall = longint'(warm_fall);
    fork
      begin
        env.wait_cycles(width);
        warm_release();
      end
      begin
        env.wait_cycles(int'(edge_high) + PULSE_FIRST_REQUEST_EDGE - 1);
        env.sm.vif.test_req[c] = 1'b1;
        env.wait_cycles(1);
        env.sm.vif.test_req[c] = 1'b0;
      end
      begin
        env.wait_cycles(int'(edge_high) + PULSE_THAW_AFTER_EDGE);
        env.sm.vif.test_req[q] = 1'b1;
        fork
          begin
            env.wait_cycles(1);
            env.sm.vif.test_req[q] = 1'b0;
          end
        join_none
        apb_first_read(blh_top_regs::ID, 32'h424C_0100, {"the thaw of ", what}, 2, 2);
      end
    join
    wait (freeze_watch_done);
    pulse_check_request(q, {"request in the first cycle after the thaw of ", what});
    pulse_settle(a, b, c, what);
    check_no_done(c, {"for a request at the last edge before the internal reset lifts, ", what});
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, {"PENDING after ", what});
    env.apb.read_check(blh_top_regs::RUNNING, 0, '1, {"RUNNING after ", what});
  end
  blh_top_log::info(
      $sformatf("%0d APB rounds, %0d TAP rounds in the traffic", pulse_apb_rounds, tap_traffic_ops
      ));

  // Every partition runs again
  program_globals(200);
  for (int unsigned p = 1; p < 4; p++) begin
    blh_top_run run = phase_run(p, 1, 2, 4);
    launch(run);
    finish_run(run);
  end
  env.apb.strict_waits = 1;
endtask
