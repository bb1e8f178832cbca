// Warm resets that meet a run end, a fault report or a request, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_recovery(output bit handled);
  handled = 1;
  case (name)
    "reset_warm_done": reset_warm_done();
    "reset_warm_report": reset_warm_report();
    "dr16_recover_admit": dr16_recover_admit();
    default: handled = 0;
  endcase
endtask

// The sweep starts 12 cycles before a reset whose freeze meets the end as it
// leaves the sequencer, far enough back to find the run out of service
localparam int unsigned END_SWEEP_BEFORE = WARM_END_LENGTH + WARM_FREEZE_EDGE + 12;
localparam int unsigned END_SWEEP_AFTER = 3;
localparam int unsigned END_TRACE_LIMIT = 40_000;
localparam int unsigned END_TRACE_TAIL = 12;
localparam int unsigned END_QUIET_CYCLES = 400;

// Cycle after rst_n falls whose port values the guard freezes
localparam int unsigned END_FREEZE_SEEN = WARM_FREEZE_EDGE;

// RESULT code before any run has ended
localparam int unsigned RESULT_NONE_CODE = 15;

// Cycles from the first unfrozen cycle to the sm_done of a kept run end
localparam int unsigned KEPT_DONE_AFTER_THAW = WARM_END_LENGTH + 1;

// Runs that ended before the reset, after it and by recovery
int unsigned ends_before;
int unsigned ends_kept;
int unsigned ends_recovered;

// Out of service at the ports in each cycle of the reference run, from the
// rise of reset_req
bit end_out_of_service[$];

function bit port_out_of_service(int unsigned p);
  return env.part_vif.clamp[p] || (env.part_vif.quiesce_req[p] && env.part_vif.quiesce_ack[p]);
endfunction

// Program the run again, because a warm reset clears the configuration
task end_program(blh_top_run run);
  program_globals(200);
  env.program_config(run);
  env.program_table(run);
endtask

// Request the run and return the cycle in which reset_req rises
task end_start(blh_top_run run, output longint raise_at);
  int unsigned p = run.partition;
  env.sm.dones.delete();
  env.sm.reports.delete();
  env.arm(run, 0);
  env.sm.request(p);
  raise_at = -1;
  for (int unsigned waited = 0; waited < END_TRACE_LIMIT && raise_at < 0; waited++) begin
    env.wait_cycles(1);
    if (env.part_vif.reset_req[p]) raise_at = longint'(env.cycle());
  end
  if (raise_at < 0) blh_top_log::error($sformatf("partition %0d: reset_req never rose", p));
endtask

// Check that no further run end or report of the partition comes
task end_check_quiet(int unsigned p, string what);
  blh_top_done_t   done;
  blh_top_report_t report;
  env.wait_cycles(END_QUIET_CYCLES);
  if (env.sm.take_done(p, done)) begin
    blh_top_log::error($sformatf("%s: second sm_done, result %0d", what, done.result));
  end
  if (env.sm.take_report(p, report)) begin
    blh_top_log::error($sformatf("%s: second fault report, code %0d", what, report.code));
  end
endtask

// Take the run's own end and its report
task end_check_result(int unsigned p, int unsigned expected, int unsigned interval, string what);
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  env.wait_done(p, 4000, done, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("%s: the run ended with nothing", what));
    return;
  end
  blh_top_log::check({what, ": sm_result"}, done.result, expected);
  env.wait_released(p);
  env.wait_report(p, 4000, report, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("%s: no fault report", what));
  end else begin
    blh_top_log::check({what, ": fault code"}, report.code, expected);
    blh_top_log::check({what, ": fault interval"}, report.interval, interval);
  end
endtask

// Run without a reset and note where sm_done falls after reset_req rises
task end_reference(blh_top_run run, int unsigned expected, int unsigned interval,
                   output longint release_cycles);
  longint raise_at;
  longint done_at = -1;
  int unsigned p = run.partition;
  end_program(run);
  end_start(run, raise_at);
  end_out_of_service.delete();
  for (int unsigned waited = 0; waited < END_TRACE_LIMIT && done_at < 0; waited++) begin
    end_out_of_service.push_back(port_out_of_service(p));
    if (env.sm.vif.done[p]) done_at = longint'(env.cycle());
    else env.wait_cycles(1);
  end
  repeat (END_TRACE_TAIL) begin
    env.wait_cycles(1);
    end_out_of_service.push_back(port_out_of_service(p));
  end
  release_cycles = done_at - raise_at;
  end_check_result(p, expected, interval, "run without a reset");
  env.disarm(p);
  end_check_quiet(p, "run without a reset");
endtask

// Assert rst_n a set number of cycles before the run's sm_done and check
// that the run ends once, with its own result or with a recovery
task end_sweep_run(blh_top_run run, int unsigned expected, int unsigned interval,
                   longint release_cycles, int ahead);
  longint raise_at;
  longint done_after = -1;
  bit done_before;
  int unsigned p = run.partition;
  int unsigned assert_at = int'(release_cycles) - ahead;
  bit out_of_service = end_out_of_service[assert_at+END_FREEZE_SEEN];
  string what = $sformatf("rst_n %0d cycles before sm_done", ahead);

  // Place rst_n on the chosen cycle
  end_program(run);
  end_start(run, raise_at);
  env.wait_cycles(assert_at);
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  expect_recover[p] = out_of_service;
  blh_top_log::info(
      $sformatf(
      "%s, partition %s at the freeze", what, out_of_service ? "out of service" : "in service"));
  warm_assert(1);
  env.wait_cycles(20);
  done_before = env.sm.dones.size() != 0;
  warm_release();
  fork
    begin
      for (int unsigned waited = 0; waited < 100 && done_after < 0; waited++) begin
        env.wait_cycles(1);
        if (env.sm.vif.done[p]) done_after = longint'(env.cycle() - warm_rise);
      end
    end
  join_none
  wait (freeze_watch_done);

  // Expect exactly one outcome
  if (out_of_service) begin
    check_recovery(p);
    ends_recovered++;
  end else begin
    end_check_result(p, expected, interval, what);
    env.disarm(p);
    if (done_before) begin
      ends_before++;
    end else begin
      ends_kept++;
      blh_top_log::info($sformatf(
                        "%s: kept end, sm_done %0d cycles after rst_n rose", what, done_after));
      if (done_after < longint'(warm_thaw_cycles() - 1 + KEPT_DONE_AFTER_THAW) ||
          done_after > longint'(warm_thaw_cycles() + KEPT_DONE_AFTER_THAW)) begin
        blh_top_log::error($sformatf(
                           "%s: kept end came %0d cycles after rst_n rose", what, done_after));
      end
    end
  end
  end_check_quiet(p, what);
endtask

// rst_n asserted at each cycle around the end of a failing run
task reset_warm_done();
  blh_top_run run;
  int unsigned p = GENERIC_PART;
  int unsigned expected;
  int unsigned interval;
  longint release_cycles;
  longint repeated;

  env.apb.strict_waits = 0;

  // Check that power-on left no run end behind
  env.wait_cycles(50);
  for (int unsigned part = 0; part < PARTS; part++) begin
    bit [31:0] word;
    blh_top_done_t done;
    blh_top_report_t report;
    if (env.sm.take_done(part, done)) begin
      blh_top_log::error($sformatf(
                         "partition %0d: sm_done result %0d after power-on", part, done.result));
    end
    if (env.sm.take_report(part, report)) begin
      blh_top_log::error($sformatf(
                         "partition %0d: fault report code %0d after power-on", part, report.code));
    end
    env.apb.read(blh_top_regs::window(part, blh_top_regs::RESULT), word);
    blh_top_log::check($sformatf("partition %0d RESULT after power-on", part), word[3:0],
                       RESULT_NONE_CODE);
  end

  // Fail interval 1, and let quiesce_ack fall slowly so the release wait is long
  run = generic_run(p, 2, 1, 2, 3, 0);
  run.golden_flip[1] = 1'b1;
  run.compute();
  expected = run.model.outcome(run.expected_crc);
  interval = run.model.lowest_fail();
  blh_top_log::check("model result of the run", expected, MODEL_FAIL);
  set_handshakes(p, 2, 5, 2, 2);

  // Find sm_done twice without a reset
  end_reference(run, expected, interval, release_cycles);
  end_reference(run, expected, interval, repeated);
  blh_top_log::check("cycles from reset_req to sm_done, repeated", repeated, release_cycles);
  blh_top_log::info($sformatf("sm_done comes %0d cycles after reset_req rises", release_cycles));
  if (release_cycles <= END_SWEEP_BEFORE) begin
    blh_top_log::error("the run's exit is too short for the sweep");
    return;
  end

  // Sweep rst_n across the end of the run
  ends_before = 0;
  ends_kept = 0;
  ends_recovered = 0;
  for (int ahead = END_SWEEP_BEFORE; ahead >= -int'(END_SWEEP_AFTER); ahead--) begin
    end_sweep_run(run, expected, interval, release_cycles, ahead);
  end
  blh_top_log::info($sformatf(
                    "run ends: %0d before the reset, %0d kept, %0d recovered",
                    ends_before,
                    ends_kept,
                    ends_recovered
                    ));
  if (ends_before == 0 || ends_kept == 0 || ends_recovered == 0) begin
    blh_top_log::error("the sweep missed one kind of run end");
  end
  set_handshakes(p);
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

// ---------------------------------------------------------------------------
// Request to a recovering partition
// ---------------------------------------------------------------------------

// Cycles the recovering partition's reset controller takes to raise reset_done
localparam int unsigned RECOVERY_RESET_LATENCY = 1200;

bit admit_watch_on;
bit admit_recovered;
longint unsigned admit_quiesce_rise;
int unsigned admit_status_reads;

// Note the first quiesce_req rise after the warm reset
task admit_watch_ports(int unsigned p);
  bit quiesce_q = env.part_vif.quiesce_req[p];
  admit_quiesce_rise = 0;
  while (admit_watch_on) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[p] && !quiesce_q && admit_quiesce_rise == 0) begin
      admit_quiesce_rise = env.cycle();
    end
    quiesce_q = env.part_vif.quiesce_req[p];
  end
endtask

// Read STATUS and RUNNING back to back with exact wait states until the
// recovery ends. A snapshot of p would hold the window read off.
task admit_watch_status(int unsigned p, bit expect_pending, longint unsigned pending_from);
  while (admit_watch_on && !admit_recovered) begin
    bit [31:0] status;
    bit [31:0] running;
    bit in_reset_wait;
    in_reset_wait = env.part_vif.reset_req[p] && !env.part_vif.reset_done[p];
    env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), status);
    in_reset_wait &= env.part_vif.reset_req[p] && !env.part_vif.reset_done[p];
    env.apb.read(blh_top_regs::RUNNING, running);
    if (admit_recovered) break;
    admit_status_reads++;
    if (status[1] || running[p]) begin
      blh_top_log::error(
          $sformatf(
          "partition %0d admitted during its recovery: STATUS %h RUNNING %h", p, status, running));
    end
    if (in_reset_wait && !status[5]) begin
      blh_top_log::error($sformatf(
                         "partition %0d STATUS %h without recovering while recovery waits for reset_done",
                         p,
                         status
                         ));
    end
    if (expect_pending && env.cycle() > pending_from && !status[0]) begin
      blh_top_log::error(
          $sformatf("partition %0d STATUS %h lost the request taken during recovery", p, status));
    end
  end
endtask

// Warm reset in mid-shift, then a request for p from the safety manager
// that starts offset cycles after rst_n rises and lasts length cycles
task recover_admit_round(int unsigned p, int unsigned offset, int unsigned length, bit must_take,
                         bit hold_report);
  blh_top_run run_old;
  blh_top_run run_new;
  blh_top_done_t done;
  blh_top_report_t report;
  bit reached;
  bit seen;
  bit taken;
  bit [31:0] word;
  longint unsigned release_cycle;
  longint unsigned recovered_cycle;
  longint unsigned pending_from;

  blh_top_log::info($sformatf(
                    "request %0d cycles after rst_n rises, held %0d cycles%s",
                    offset,
                    length,
                    hold_report ? ", recovery report held back" : ""
                    ));

  // Run the partition into mid-shift with a slow reset controller
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  program_globals(200);
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  set_handshakes(p, 2, 2, RECOVERY_RESET_LATENCY, 2);
  run_old = phase_run(p, 2, 12, 6);
  launch(run_old);
  wait_phases('{p}, '{PHASE_SHIFT}, 100000, reached);
  if (!reached) return;

  // Warm reset
  expect_recover = '0;
  expect_faulted = '0;
  expect_recover[p] = 1'b1;
  expect_scan_state = expect_recover;
  if (hold_report) env.sm.ready_percent = 0;
  warm_assert();
  env.wait_cycles(20);

  // Release rst_n and drive the request
  admit_watch_on = 1;
  fork
    admit_watch_ports(p);
  join_none
  warm_release();
  release_cycle = env.cycle();
  pending_from  = release_cycle + offset + length + 2 * ROUND_TRIP + 12;
  fork
    begin
      env.wait_cycles(offset);
      env.sm.vif.test_req[p] = 1'b1;
      env.wait_cycles(length);
      env.sm.vif.test_req[p] = 1'b0;
    end
  join_none
  wait (freeze_watch_done);
  env.wait_cycles(4);
  env.apb.strict_waits = 1;

  // Find out whether the request was taken
  while (env.cycle() < pending_from) env.wait_cycles(1);
  env.apb.read(blh_top_regs::PENDING, word);
  taken = word[p];
  blh_top_log::info($sformatf("PENDING %h after the request", word));
  if (must_take && !taken) begin
    blh_top_log::error($sformatf(
                       "partition %0d: request %0d cycles after rst_n rose, lasting %0d cycles, not pending",
                       p,
                       offset,
                       length
                       ));
  end

  admit_recovered = 0;

  // Reprogram the window, which the warm reset cleared, while checking
  // that nothing is admitted or snapshotted during the recovery
  run_new = phase_run(p, 2, 4, 5);
  run_new.compute();
  fork
    admit_watch_status(p, taken, pending_from);
    begin
      env.program_config(run_new);
      env.program_table(run_new);
    end
    begin
      env.wait_done(p, 20 * RECOVERY_RESET_LATENCY, done, seen);
      admit_recovered = 1;
      recovered_cycle = env.cycle();
      if (seen) blh_top_log::check("result of the recovery", done.result, MODEL_RECOVERED);
    end
  join
  blh_top_log::info($sformatf(
                    "recovery ended %0d cycles after rst_n rose, %0d status reads during it",
                    recovered_cycle - release_cycle,
                    admit_status_reads
                    ));
  if (admit_status_reads == 0) blh_top_log::error("no status read during the recovery");
  admit_status_reads = 0;
  exit_watch_stop[p] = 1'b1;
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;

  // Hold the recovery's report back, and check that the request waits for it
  if (hold_report) begin
    for (int unsigned i = 0; i < 300; i++) begin
      env.wait_cycles(1);
      if (admit_quiesce_rise != 0) break;
    end
    env.apb.read_check(blh_top_regs::window(p, blh_top_regs::STATUS), taken ? 32'h1 : 32'h0, 32'h3,
                       "STATUS with the recovery report not taken");
    if (admit_quiesce_rise != 0) begin
      blh_top_log::error($sformatf("partition %0d admitted before its recovery report was taken", p
                         ));
    end
    env.sm.ready_percent = 100;
  end
  env.wait_report(p, 4000, report, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for the recovery", p));
  end else begin
    blh_top_log::check("fault code of the recovery", report.code, MODEL_RECOVERED);
    blh_top_log::check("fault interval of the recovery", report.interval, 0);
  end

  // The request runs after the recovery, with the configuration written during it
  set_handshakes(p);
  if (taken) begin
    env.arm(run_new);
    finish_run(run_new);
    if (admit_quiesce_rise != 0 && admit_quiesce_rise <= recovered_cycle) begin
      blh_top_log::error($sformatf(
                         "partition %0d: quiesce_req rose %0d cycles after rst_n, before the recovery ended at %0d",
                         p,
                         admit_quiesce_rise - release_cycle,
                         recovered_cycle - release_cycle
                         ));
    end
  end else begin
    env.wait_cycles(800);
    check_no_done(p, "for a request that was not taken");
    if (admit_quiesce_rise != 0) begin
      blh_top_log::error($sformatf("partition %0d ran a request that PENDING never showed", p));
    end
    env.apb.read_check(blh_top_regs::window(p, blh_top_regs::RESULT), MODEL_RECOVERED, 32'hF,
                       "RESULT after the recovery");
  end
  admit_watch_on = 0;
  env.wait_cycles(2);
endtask

// A safety-manager request meets a recovering partition whose status
// stages have just left reset (DR-16)
task dr16_recover_admit();
  int unsigned p = GENERIC_PART;

  // First cycle after the release, while the internal reset may still drop it
  recover_admit_round(p, 0, 1, 0, 0);

  // Held from the first cycle past the unfreeze and two round trips
  recover_admit_round(p, 0, WARM_THAW_AFTER_HIGH + 2 * ROUND_TRIP, 1, 1);

  // One cycle after the internal reset has lifted, while the stages refill
  for (int unsigned offset = 4; offset <= 4 + ROUND_TRIP; offset += ROUND_TRIP / 2) begin
    recover_admit_round(p, offset, 1, 1, 0);
  end
  env.apb.strict_waits = 1;
endtask
