// Top-level tests of late aborts and of a fault report across a warm reset

task dispatch_access(output bit handled);
  handled = 1;
  case (name)
    "abort_deadline": abort_deadline();
    "reset_warm_report": reset_warm_report();
    default: handled = 0;
  endcase
endtask

// Cycles by which an abort must precede sm_done to give ABORTED, as the
// interface specification gives them under Aborts. A CMD_ABORT write counts
// from the cycle of its completion and has the same figure as sm_abort.
localparam int unsigned SM_ABORT_LEAD = (PARTS > 4) ? 11 : 9;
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

// Fields of the report on the port, in the agent's terms
function bit report_on_port(int unsigned p, int unsigned code, int unsigned interval);
  return env.sm.vif.fault_valid && env.sm.vif.fault_partition == p &&
      env.sm.vif.fault_code == code && env.sm.vif.fault_interval == interval;
endfunction

// A fault report not taken when rst_n asserts is offered again after the
// reset and taken once, and the partition runs again only after that
task reset_warm_report();
  blh_top_run run;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  bit offered;
  int unsigned expected;
  int unsigned interval;
  int unsigned p = GENERIC_PART;
  bit [31:0] word;

  // Fail one run and leave its report waiting
  program_globals();
  run = generic_run(p, 2, 1, 2, 2, 0);
  run.golden_flip[1] = 1'b1;
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  interval = run.model.lowest_fail();
  blh_top_log::check("model result of the failing run", expected, MODEL_FAIL);
  env.program_config(run);
  env.program_table(run);
  env.sm.ready_percent = 0;
  env.arm(run, 0);
  env.sm.request(p);
  env.wait_done(p, 40_000, done, seen);
  if (seen) blh_top_log::check("result of the failing run", done.result, expected);
  env.wait_released(p);
  env.disarm(p);
  offered = 0;
  for (int unsigned waited = 0; waited < 200 && !offered; waited++) begin
    env.wait_cycles(1);
    offered = report_on_port(p, expected, interval);
  end
  if (!offered) blh_top_log::error("the fault report was never offered before the reset");
  blh_top_log::info($sformatf("partition %0d: report code %0d interval %0d waiting, rst_n next",
                              p, expected, interval));

  // Request again while the report waits; it must not start
  env.sm.request(p);
  env.wait_cycles(60);
  env.apb.read(blh_top_regs::RUNNING, word);
  blh_top_log::check("RUNNING while the report waits", word[p], 0);

  // Warm reset with every partition in service
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  warm_assert();
  env.wait_cycles(20);
  warm_release();
  wait (freeze_watch_done);

  // The same report comes back and is taken once
  offered = 0;
  for (int unsigned waited = 0; waited < 200 && !offered; waited++) begin
    env.wait_cycles(1);
    offered = report_on_port(p, expected, interval);
  end
  if (!offered) blh_top_log::error("the waiting fault report was lost with the warm reset");
  env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
  blh_top_log::check("STATUS.running while the report waits after the reset", word[1], 0);
  env.sm.reports.delete();
  env.sm.ready_percent = 100;
  env.wait_report(p, 200, report, seen);
  if (!seen) begin
    blh_top_log::error("no fault report taken after the warm reset");
  end else begin
    blh_top_log::check("fault code after the warm reset", report.code, expected);
    blh_top_log::check("fault interval after the warm reset", report.interval, interval);
  end
  env.wait_cycles(200);
  if (env.sm.take_report(p, report)) begin
    blh_top_log::error($sformatf("second fault report code %0d after the warm reset",
                                 report.code));
  end
  blh_top_log::info("the kept report was taken once");
  env.sm.ready_percent = 50;

  // The partition is admitted again and fails the same way. The reset
  // cleared EXPECTED_CRC but kept the table, so only the CRC is written.
  program_globals();
  env.program_config(run);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  env.arm(run, 0);
  env.sm.request(p);
  env.wait_done(p, 40_000, done, seen);
  if (seen) blh_top_log::check("result of the run after the reset", done.result, expected);
  env.wait_released(p);
  env.disarm(p);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error("no fault report for the run after the reset");
  else blh_top_log::check("fault code of the run after the reset", report.code, expected);
endtask
