// Warm reset across the end of a run

task dispatch_warm_done(output bit handled);
  handled = 1;
  case (name)
    "reset_warm_done": reset_warm_done();
    default: handled = 0;
  endcase
endtask

localparam int unsigned END_SWEEP_BEFORE = 20;
localparam int unsigned END_SWEEP_AFTER = 3;
localparam int unsigned END_TRACE_LIMIT = 40_000;
localparam int unsigned END_TRACE_TAIL = 12;
localparam int unsigned END_QUIET_CYCLES = 400;

// Cycle after rst_n falls whose port values the guard freezes
localparam int unsigned END_FREEZE_SEEN = 3;

// RESULT code before any run has ended
localparam int unsigned RESULT_NONE_CODE = 15;

// Cycles from the thaw to the sm_done of a kept run end
localparam int unsigned KEPT_DONE_AFTER_THAW = (PARTS > 4) ? 7 : 6;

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
      if (done_after < longint'(WARM_THAW_CYCLES - 1 + KEPT_DONE_AFTER_THAW) ||
          done_after > longint'(WARM_THAW_CYCLES + KEPT_DONE_AFTER_THAW)) begin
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
