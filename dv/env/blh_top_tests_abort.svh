// Abort and handshake-timeout tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_abort(output bit handled);
  handled = 1;
  case (name)
    "abort_sweep": abort_sweep();
    "abort_deadline": abort_deadline();
    "abort_reset_hold": abort_reset_hold();
    "abort_reset_expiry": abort_reset_expiry();
    "abort_exit_sweep": abort_exit_sweep();
    "quiesce_timeouts": quiesce_timeouts();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// Aborts swept across a whole run
// ---------------------------------------------------------------------------

// Start a run and abort it a number of cycles after the request, or let it
// finish when it ends first. An abort before reset_done rises gives ABORTED.
// Once reset_done has risen the release completes normally, and the
// specification leaves the result open, so either result passes.
task abort_at_offset(blh_top_run run, int unsigned offset, int unsigned expected,
                     output bit aborted);
  blh_top_done_t done;
  bit seen = 0;
  bit reset_seen = 0;
  longint abort_cycle = 0;
  longint done_cycle = -1;
  int unsigned want;
  int unsigned p = run.partition;
  env.arm(run, 0);
  env.sm.request(p);
  for (int unsigned cycle = 0; cycle < offset && !seen; cycle++) begin
    env.wait_cycles(1);
    seen = env.sm.take_done(p, done);
    reset_seen |= env.part_vif.reset_done[p];
  end
  aborted = !seen;
  want = expected;

  // Abort next cycle and note the cycle of sm_done
  if (aborted) begin
    env.part_vif.cfg_stop[p] = 1'b1;
    abort_cycle = longint'(env.cycle()) + 1;
    if (env.sm.vif.done[p]) done_cycle = longint'(env.cycle());
    fork
      begin
        env.sm.abort(p);
        env.scoreboard.note_abort(p);
      end
    join_none
    for (int unsigned waited = 0; waited < 20_000 && done_cycle < 0; waited++) begin
      env.wait_cycles(1);
      if (env.sm.vif.done[p]) done_cycle = longint'(env.cycle());
    end
    env.wait_done(p, 4, done, seen);
    if (!reset_seen || done_cycle - abort_cycle >= longint'(SM_ABORT_LEAD)) want = MODEL_ABORTED;
    blh_top_log::info($sformatf("abort %0d cycles after the request, %0d cycles before sm_done",
                                offset, done_cycle - abort_cycle));
  end

  // Expect ABORTED unless the abort came after reset_done rose and too late
  // before sm_done
  if (seen) begin
    blh_top_log::check($sformatf("sm_result with the abort %0d cycles after the request", offset),
                       done.result, want);
  end
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();
  env.wait_cycles(20);
  env.sm.reports.delete();
endtask

// Pop every record of the fail log
task drain_fail_log();
  bit [31:0] status;
  env.apb.read(blh_top_regs::FAILLOG_STATUS, status);
  repeat (status[7:0]) env.apb.write(blh_top_regs::FAILLOG_POP, 32'h1);
endtask

task abort_sweep();
  blh_top_run run;
  blh_top_done_t done;
  bit seen;
  bit aborted;
  longint unsigned start;
  int unsigned length;
  int unsigned expected;
  int unsigned p = GENERIC_PART;
  program_globals();

  // Time one short run from its request to its end
  run = generic_run(p, 1, 1, 1, 2, 0);
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  start = env.cycle();
  env.sm.request(p);
  env.wait_done(p, 20_000, done, seen);
  length = int'(env.cycle() - start);
  env.wait_released(p);
  env.disarm(p);
  env.sm.reports.delete();
  blh_top_log::info($sformatf("a short run takes %0d cycles from request to sm_done", length));

  // Abort at every cycle of the run
  for (int unsigned offset = 0; offset <= length + 2; offset++) begin
    abort_at_offset(run, offset, expected, aborted);
  end

  // Abort a failing run with diagnosis on, across its rerun
  run = generic_run(p, 2, 2, 2, 3, 0);
  run.cfg.diag_en = 1'b1;
  run.golden_flip[0] = 1'b1;
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  start = env.cycle();
  env.sm.request(p);
  env.wait_done(p, 40_000, done, seen);
  length = int'(env.cycle() - start);
  env.wait_released(p);
  env.disarm(p);
  env.sm.reports.delete();
  drain_fail_log();
  blh_top_log::info($sformatf("a run with a rerun takes %0d cycles", length));
  for (int unsigned offset = length / 2; offset <= length; offset += 3) begin
    abort_at_offset(run, offset, expected, aborted);
    drain_fail_log();
  end
endtask

// ---------------------------------------------------------------------------
// Quiesce waits that expire
// ---------------------------------------------------------------------------

localparam int unsigned EXPIRY_QUIESCE_TIMEOUT = 200;

// Request at the falling edge of a reference cycle, so every request meets
// the same phase, and note the cycles of the first quiesce_req and sm_done
task expiry_request(int unsigned p, output longint unsigned start, output longint unsigned rise,
                    output longint unsigned done_at);
  rise = 0;
  done_at = 0;
  for (int unsigned waited = 0; waited < 8 && !env.part_vif.phase_ref; waited++) begin
    env.wait_cycles(1);
  end
  if (!env.part_vif.phase_ref) blh_top_log::error("phase_ref never came");
  start = env.cycle();
  env.sm.request(p);
  for (int unsigned waited = 0; waited < 20_000 && done_at == 0; waited++) begin
    if (rise == 0 && env.part_vif.quiesce_req[p]) rise = env.cycle();
    if (env.sm.vif.done[p]) done_at = env.cycle();
    if (done_at == 0) env.wait_cycles(1);
  end
endtask

// Request a run whose fence misbehaves and check the result, the fault code
// and the cycle of the end. With quiesce_ack stuck high, quiesce_req never
// rises, and the wait is timed from the cycle in which it rose after the
// same request with a fence that answers, request_to_rise cycles after it.
task quiesce_expiry(blh_tb_handshake_knobs_t fence, int unsigned expected,
                    longint unsigned request_to_rise, string what);
  blh_top_run run;
  blh_top_done_t done;
  blh_top_report_t report;
  blh_tb_part_knobs_t knobs;
  bit seen;
  longint unsigned start;
  longint unsigned rise;
  longint unsigned done_at;
  int unsigned p = GENERIC_PART;

  run = generic_run(p, 1, 2, 2, 4, 0);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  knobs = env.part_vif.knobs[p];
  knobs.fence = fence;
  env.part_vif.knobs[p] = knobs;
  env.wait_cycles(8);
  expiry_request(p, start, rise, done_at);
  env.wait_done(p, 20_000, done, seen);
  if (seen) blh_top_log::check({"sm_result with ", what}, done.result, expected);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error({"no fault report with ", what});
  else blh_top_log::check({"fault code with ", what}, report.code, expected);
  if (env.part_vif.clamp[p] || env.part_vif.reset_req[p] || env.part_vif.scan_en[p]) begin
    blh_top_log::error({"partition touched with ", what});
  end

  // Time the expiry from the port change of its wait
  if (expected == MODEL_ACK_STUCK) begin
    if (rise != 0) blh_top_log::error({"quiesce_req rose with ", what});
    check_expiry(what, start + request_to_rise, done_at, EXPIRY_QUIESCE_TIMEOUT, 1);
  end else begin
    check_expiry(what, rise, done_at, EXPIRY_QUIESCE_TIMEOUT);
  end
  env.disarm(p);
  knobs.fence = HANDSHAKE_DEFAULT;
  env.part_vif.knobs[p] = knobs;
  env.wait_cycles(40);
endtask

// A quiesce_ack that never rises gives QUIESCE_TIMEOUT, and one stuck high
// before the request gives ACK_STUCK; neither touches the partition
task quiesce_timeouts();
  blh_tb_handshake_knobs_t fence;
  blh_top_run run;
  blh_top_done_t done;
  bit seen;
  longint unsigned start;
  longint unsigned rise;
  longint unsigned done_at;
  longint unsigned request_to_rise;
  program_globals();
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, EXPIRY_QUIESCE_TIMEOUT);

  // Time quiesce_req from the request with a fence that answers
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run);
  expiry_request(GENERIC_PART, start, rise, done_at);
  env.wait_done(GENERIC_PART, 20_000, done, seen);
  if (seen)
    blh_top_log::check("sm_result of the run that times quiesce_req", done.result,
                       run.model.outcome(run.expected_crc));
  env.wait_released(GENERIC_PART);
  env.scoreboard.check_complete(GENERIC_PART);
  env.disarm(GENERIC_PART);
  if (rise == 0) blh_top_log::error("quiesce_req never rose with a fence that answers");
  request_to_rise = (rise > start) ? rise - start : 0;
  blh_top_log::info($sformatf("quiesce_req rises %0d cycles after the request", request_to_rise));

  fence = HANDSHAKE_DEFAULT;
  fence.never_rise = 1'b1;
  quiesce_expiry(fence, MODEL_QUIESCE_TIMEOUT, request_to_rise, "a quiesce_ack that never rises");

  fence = HANDSHAKE_DEFAULT;
  fence.stuck_high = 1'b1;
  quiesce_expiry(fence, MODEL_ACK_STUCK, request_to_rise, "a quiesce_ack stuck high");

  // The partition runs normally afterwards
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, 32'hFFFF);
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  program_and_run(run);
endtask

// Cycles by which an abort must precede sm_done to give ABORTED. The abort
// reaches the slice in cycle S + 4, the slice fixes the result in the cycle
// in which the end leaves the sequencer, and sm_done follows L cycles later.
// A CMD_ABORT write counts from the cycle of its completion and has the same
// figure as sm_abort.
localparam int unsigned ABORT_TO_SLICE = blh_pkg::FABRIC_STAGES + 4;
localparam int unsigned SM_ABORT_LEAD = ABORT_TO_SLICE + blh_pkg::RUN_END_LATENCY;
localparam int unsigned CMD_ABORT_LEAD = SM_ABORT_LEAD;
localparam int unsigned DEADLINE_LIMIT = 20_000;

// Cycles of one late-abort run, all sampled just after a falling edge
typedef struct {
  longint reset_done_at;
  longint abort_at;
  longint done_at;
  int unsigned result;
} deadline_trace_t;

// Start the abort from a falling edge, by the port or by a CMD_ABORT write
task deadline_send_abort(int unsigned p, bit from_software);
  bit [31:0] rdata;
  bit error;
  if (from_software) begin
    env.apb.transfer(1, blh_top_regs::CMD_ABORT, 32'(1) << p, 4'hF, rdata, error, 0, 1);
    if (error) blh_top_log::error("CMD_ABORT write refused");
  end else begin
    env.sm.abort(p);
  end
endtask

// Cycles from the call on a falling edge to the abort seen at the port
task deadline_calibrate(int unsigned p, bit from_software, output int unsigned latency);
  longint start;
  longint seen_at = -1;
  bit sent = 0;
  env.wait_cycles(1);
  #1ps;
  start = longint'(env.cycle());
  fork
    begin
      deadline_send_abort(p, from_software);
      sent = 1;
    end
  join_none
  for (int unsigned waited = 0; waited < 20 && seen_at < 0; waited++) begin
    #1ps;
    if (deadline_abort_seen(p, from_software)) seen_at = longint'(env.cycle());
    else env.wait_cycles(1);
  end
  wait (sent);
  env.wait_cycles(4);
  if (seen_at < 0) begin
    blh_top_log::error("abort never seen at the port");
    latency = 0;
  end else begin
    latency = int'(seen_at - start);
  end
endtask

// The abort is at the port in this cycle
function bit deadline_abort_seen(int unsigned p, bit from_software);
  if (from_software) begin
    return env.apb.vif.PSEL && env.apb.vif.PENABLE && env.apb.vif.PWRITE && env.apb.vif.PREADY &&
        env.apb.vif.PADDR == blh_top_regs::CMD_ABORT && env.apb.vif.PWDATA[p];
  end
  return env.sm.vif.abort[p];
endfunction

// Run once, sending the abort so that it is at the port a set number of
// cycles after reset_done rises, or not at all when the offset is negative
task deadline_run(blh_top_run run, bit from_software, int offset, int unsigned latency,
                  output deadline_trace_t trace);
  blh_top_done_t done;
  bit seen;
  bit sent = 1;
  int unsigned p = run.partition;
  trace = '{reset_done_at: -1, abort_at: -1, done_at: -1, result: 0};
  env.arm(run, 0);
  env.sm.request(p);

  // Find the rise of reset_done at the partition
  for (int unsigned waited = 0; waited < DEADLINE_LIMIT && trace.reset_done_at < 0; waited++) begin
    env.wait_cycles(1);
    #1ps;
    if (env.part_vif.reset_done[p]) trace.reset_done_at = longint'(env.cycle());
  end
  if (trace.reset_done_at < 0) begin
    blh_top_log::error($sformatf("partition %0d: reset_done never rose", p));
    return;
  end

  // Send the abort and watch the ports until sm_done
  if (offset >= 0) begin
    int wait_for = offset - int'(latency);
    if (wait_for < 0) begin
      blh_top_log::error($sformatf("abort offset %0d is shorter than its latency %0d", offset,
                                   latency));
      wait_for = 0;
    end
    if (wait_for > 0) begin
      env.wait_cycles(wait_for);
      #1ps;
    end
    env.part_vif.cfg_stop[p] = 1'b1;
    sent = 0;
    fork
      begin
        deadline_send_abort(p, from_software);
        env.scoreboard.note_abort(p);
        sent = 1;
      end
    join_none
  end
  for (int unsigned waited = 0; waited < DEADLINE_LIMIT && trace.done_at < 0; waited++) begin
    #1ps;
    if (offset >= 0 && trace.abort_at < 0 && deadline_abort_seen(p, from_software)) begin
      trace.abort_at = longint'(env.cycle());
    end
    if (env.sm.vif.done[p]) trace.done_at = longint'(env.cycle());
    else env.wait_cycles(1);
  end
  wait (sent);
  env.wait_done(p, 4, done, seen);
  if (seen) trace.result = done.result;
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();
  env.wait_cycles(20);
  env.sm.reports.delete();
endtask

// Place the abort one cycle either side of the stated lead, and on it
task deadline_sweep(blh_top_run run, bit from_software, int unsigned expected);
  deadline_trace_t trace;
  int unsigned latency;
  int unsigned lead = from_software ? CMD_ABORT_LEAD : SM_ABORT_LEAD;
  string source = from_software ? "CMD_ABORT" : "sm_abort";
  longint release_cycles;
  int unsigned p = run.partition;

  // Measure the release from reset_done to sm_done twice without an abort
  deadline_calibrate(p, from_software, latency);
  deadline_run(run, from_software, -1, latency, trace);
  release_cycles = trace.done_at - trace.reset_done_at;
  blh_top_log::check("result without an abort", trace.result, expected);
  deadline_run(run, from_software, -1, latency, trace);
  blh_top_log::check("cycles from reset_done to sm_done, repeated",
                     longint'(trace.done_at - trace.reset_done_at), release_cycles);
  blh_top_log::info($sformatf("%s: sm_done %0d cycles after reset_done, the abort reaches the port %0d cycles after it is sent",
                              source, release_cycles, latency));
  if (release_cycles <= longint'(lead) + 1) begin
    blh_top_log::error($sformatf("release of %0d cycles leaves no room for a late %s",
                                 release_cycles, source));
    return;
  end

  // Check each placement and the result it gives
  for (int unsigned ahead = lead + 1; ahead + 2 > lead; ahead--) begin
    int unsigned want = (ahead >= lead) ? MODEL_ABORTED : expected;
    deadline_run(run, from_software, int'(release_cycles) - int'(ahead), latency, trace);
    blh_top_log::check($sformatf("%s %0d cycles before sm_done: cycle of the abort", source, ahead
                                 ), longint'(trace.abort_at - trace.reset_done_at),
                       release_cycles - longint'(ahead));
    blh_top_log::check($sformatf("%s %0d cycles before sm_done: cycle of sm_done", source, ahead),
                       longint'(trace.done_at - trace.reset_done_at), release_cycles);
    blh_top_log::check($sformatf("%s %0d cycles before sm_done: result", source, ahead),
                       trace.result, want);
    blh_top_log::info($sformatf("%s %0d cycles before sm_done gives result %0d", source,
                                trace.done_at - trace.abort_at, trace.result));
  end
endtask

// A late abort gives ABORTED only when it leads sm_done by the stated figure
task abort_deadline();
  blh_top_run run;
  int unsigned expected;
  program_globals();
  run = generic_run(GENERIC_PART, 1, 1, 1, 2, 0);
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  env.program_config(run);
  env.program_table(run);
  blh_top_log::info($sformatf("stated leads: sm_abort %0d, CMD_ABORT %0d cycles", SM_ABORT_LEAD,
                              CMD_ABORT_LEAD));
  deadline_sweep(run, 0, expected);
  deadline_sweep(run, 1, expected);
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
// rose, or none when offset is negative. The abort changes neither the
// result nor the cycle of the expiry's sm_done.
task abort_near_reset_expiry(int unsigned p, int offset);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  blh_top_done_t done;
  bit seen;
  longint unsigned raised;
  longint unsigned ended = 0;
  string what = (offset < 0) ? "a reset-done timeout" :
      $sformatf("a reset-done timeout with an abort %0d cycles after reset_req", offset);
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
  gap_expect_end(p, MODEL_RESET_TIMEOUT, 1, what);
  check_expiry(what, env.part_vif.reset_req[p] ? raised : 0, ended, GAP_RESET_TIMEOUT);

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
  longint unsigned done_rise = 0;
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
      if (done_rise == 0 && env.part_vif.reset_done[p]) done_rise = env.cycle();
      ended = (done_rise != 0) && (offset < 0 || aborted != 0);
    end
  join

  // An abort after reset_done has risen lets the release complete, so the
  // 64-cycle bound applies only to an abort that came before the rise
  if (offset >= 0 && done_rise != 0 && done_rise < aborted) begin
    blh_top_log::info($sformatf("%s: reset_done rose %0d cycles before the abort", what,
                                aborted - done_rise));
  end else if (offset >= 0) begin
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
  for (
      int offset = int'(last_fall) - int'(ABORT_TO_SLICE) - 4;
      offset <= int'(last_fall) + 6;
      offset++
  ) begin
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

// Sweep the abort across the reset-done expiry, which the Timeouts rule
// places in the cycle GAP_RESET_TIMEOUT - 1 after reset_req rises, from
// before the abort can reach the slice ahead of it. The timeout result is
// kept whether the abort comes before or after it, and a recover afterwards
// ends with RECOVERED.
task abort_reset_expiry();
  int unsigned p = GENERIC_PART;
  int expiry = int'(GAP_RESET_TIMEOUT) - 1;
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, GAP_RESET_TIMEOUT);
  abort_near_reset_expiry(p, -1);
  for (int offset = expiry - int'(ABORT_TO_SLICE) - 5; offset <= expiry + 6; offset++) begin
    abort_near_reset_expiry(p, offset);
  end
  env.apb.write(blh_top_regs::RESET_TIMEOUT, 32'hFFFF);
endtask
