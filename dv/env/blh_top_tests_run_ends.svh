// Cancel, refusal and ACK_STUCK run ends, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_run_ends(output bit handled);
  handled = 1;
  case (name)
    "run_end_cancels": run_end_cancels();
    default: handled = 0;
  endcase
endtask

localparam int unsigned ENDS_REFUSED_COST = 101;
localparam bit [31:0] ENDS_LOCK_KEY = 32'h4C4F_434B;

// Sweep classes of an abort or a budget write near an admission
localparam int unsigned SWEEP_PENDING = 0;
localparam int unsigned SWEEP_SNAPSHOT = 1;
localparam int unsigned SWEEP_STARTED = 2;

int unsigned ends_cases;
string ends_what;

// Port history of the partition under test, kept by ends_watch
bit ends_watching;
bit ends_touched;
int unsigned ends_quiesce_rises;
longint unsigned ends_scan_fall;
longint unsigned ends_scan_en_fall;
longint unsigned ends_reset_rise;
longint unsigned ends_reset_done_rise;
longint unsigned ends_reset_fall;
longint unsigned ends_reset_done_fall;
longint unsigned ends_clamp_rise;
longint unsigned ends_clamp_fall;
longint unsigned ends_quiesce_fall;
longint unsigned ends_done_cycles[$];

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------

// Note the last change of every exit signal and any departure from mission values
task ends_watch(int unsigned p);
  bit scan_q = 0;
  bit scan_en_q = 0;
  bit clamp_q = env.part_vif.clamp[p];
  bit reset_q = env.part_vif.reset_req[p];
  bit reset_done_q = env.part_vif.reset_done[p];
  bit quiesce_q = env.part_vif.quiesce_req[p];
  while (ends_watching) begin
    bit scan;
    bit clamp;
    bit reset;
    bit reset_done;
    bit quiesce;
    longint unsigned now;
    env.wait_cycles(1);
    now = env.cycle();
    scan = env.part_vif.scan_en[p] || (env.part_vif.tp_en[p] != '0);
    clamp = env.part_vif.clamp[p];
    reset = env.part_vif.reset_req[p];
    reset_done = env.part_vif.reset_done[p];
    quiesce = env.part_vif.quiesce_req[p];
    if (scan || clamp || reset || env.part_vif.cg_en[p] != '1) ends_touched = 1;
    if (quiesce && !quiesce_q) ends_quiesce_rises++;
    if (!quiesce && quiesce_q) ends_quiesce_fall = now;
    if (!scan && scan_q) ends_scan_fall = now;
    if (!env.part_vif.scan_en[p] && scan_en_q) ends_scan_en_fall = now;
    if (clamp && !clamp_q) ends_clamp_rise = now;
    if (!clamp && clamp_q) ends_clamp_fall = now;
    if (reset && !reset_q) ends_reset_rise = now;
    if (!reset && reset_q) ends_reset_fall = now;
    if (reset_done && !reset_done_q) ends_reset_done_rise = now;
    if (!reset_done && reset_done_q) ends_reset_done_fall = now;
    if (env.sm.vif.done[p]) ends_done_cycles.push_back(now);
    scan_q = scan;
    scan_en_q = env.part_vif.scan_en[p];
    clamp_q = clamp;
    reset_q = reset;
    reset_done_q = reset_done;
    quiesce_q = quiesce;
  end
endtask

// Forget the departures seen so far, keeping the last changes
function void ends_mark();
  ends_touched = 0;
  ends_quiesce_rises = 0;
  ends_done_cycles.delete();
endfunction

// Start a case: clear IRQ_STATUS and watch the partition
task ends_begin(int unsigned p, string what);
  ends_cases++;
  ends_what = what;
  blh_top_log::info($sformatf("case %0d, partition %0d: %s", ends_cases, p, what));
  env.apb.write(blh_top_regs::IRQ_STATUS, 32'h1F);
  env.apb.read_check(blh_top_regs::IRQ_STATUS, 0, 32'h3, {"IRQ_STATUS before ", what});
  ends_scan_fall = 0;
  ends_scan_en_fall = 0;
  ends_reset_rise = 0;
  ends_reset_done_rise = 0;
  ends_reset_fall = 0;
  ends_reset_done_fall = 0;
  ends_clamp_rise = 0;
  ends_clamp_fall = 0;
  ends_quiesce_fall = 0;
  ends_mark();
  ends_watching = 1;
  fork
    ends_watch(p);
  join_none
endtask

// End a case: IRQ_STATUS shows done, and fault exactly when a report was
// given, irq follows both, and a W1C clears it
task ends_finish(bit report);
  bit [31:0] word;
  ends_watching = 0;
  env.wait_cycles(2);
  env.apb.read(blh_top_regs::IRQ_STATUS, word);
  blh_top_log::check({"IRQ_STATUS.done after ", ends_what}, word[0], 1);
  blh_top_log::check({"IRQ_STATUS.fault after ", ends_what}, word[1], report);
  if (env.sm.vif.irq !== 1'b1) blh_top_log::error({"irq low after ", ends_what});
  env.apb.write(blh_top_regs::IRQ_STATUS, 32'h3);
  env.wait_cycles(1);
  if (env.sm.vif.irq !== 1'b0) blh_top_log::error({"irq high after the W1C, ", ends_what});
  env.check_counters();
endtask

// Fail on any further end of the partition within a number of cycles
task ends_no_more(int unsigned p, int unsigned cycles, string what);
  blh_top_done_t done;
  bit more;
  env.wait_cycles(cycles);
  more = env.sm.take_done(p, done);
  while (more) begin
    blh_top_log::error(
        $sformatf("partition %0d: a second end with result %0d after %s", p, done.result, what));
    more = env.sm.take_done(p, done);
  end
endtask

// Return the result field of RESULT
task ends_result(int unsigned p, output int unsigned result);
  bit [31:0] word;
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  result = word[3:0];
endtask

// Check the pending and running bits of PENDING, RUNNING and STATUS
task ends_check_pending(int unsigned p, bit pending, bit running, string what);
  bit [31:0] word;
  env.apb.read(blh_top_regs::PENDING, word);
  blh_top_log::check($sformatf("PENDING[%0d] %s", p, what), word[p], pending);
  env.apb.read(blh_top_regs::RUNNING, word);
  blh_top_log::check($sformatf("RUNNING[%0d] %s", p, what), word[p], running);
  env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
  blh_top_log::check($sformatf("partition %0d STATUS.pending %s", p, what), word[0], pending);
  blh_top_log::check($sformatf("partition %0d STATUS.running %s", p, what), word[1], running);
endtask

// Check the faulted bit of FAULTED and STATUS
task ends_check_faulted(int unsigned p, bit faulted, string what);
  bit [31:0] word;
  env.apb.read(blh_top_regs::FAULTED, word);
  blh_top_log::check($sformatf("FAULTED[%0d] %s", p, what), word[p], faulted);
  env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
  blh_top_log::check($sformatf("partition %0d STATUS.faulted %s", p, what), word[6], faulted);
endtask

function bit ends_mission(int unsigned p);
  return !env.part_vif.scan_en[p] && env.part_vif.tp_en[p] == '0 && env.part_vif.cg_en[p] == '1 &&
      !env.part_vif.clamp[p] && !env.part_vif.reset_req[p] && !env.part_vif.quiesce_req[p];
endfunction

function void ends_check_untouched(int unsigned p, bit quiesce_allowed, string what);
  if (ends_touched || (!quiesce_allowed && ends_quiesce_rises != 0)) begin
    blh_top_log::error(
        $sformatf(
        "partition %0d touched by %s (quiesce_req rose %0d times)", p, what, ends_quiesce_rises));
  end
endfunction

// The partition is at mission values, and its last scan activity was
// followed by a whole reset handshake before clamp and quiesce_req fell
function void ends_check_exit(int unsigned p, string what);
  if (!ends_mission(p)) begin
    blh_top_log::error($sformatf(
                       "partition %0d not at mission values after %s: quiesce_req %b clamp %b scan_en %b reset_req %b cg_en %b",
                       p,
                       what,
                       env.part_vif.quiesce_req[p],
                       env.part_vif.clamp[p],
                       env.part_vif.scan_en[p],
                       env.part_vif.reset_req[p],
                       env.part_vif.cg_en[p]
                       ));
  end
  if (ends_clamp_rise == 0 || !(ends_scan_fall < ends_reset_rise &&
                                ends_reset_rise < ends_reset_done_rise &&
                                ends_reset_done_rise < ends_reset_fall &&
                                ends_reset_fall < ends_reset_done_fall &&
                                ends_reset_done_fall < ends_clamp_fall &&
                                ends_clamp_fall <= ends_quiesce_fall)) begin
    blh_top_log::error($sformatf(
                       "partition %0d left without a whole reset after %s: clamp up %0d, scan off %0d, reset_req %0d-%0d, reset_done %0d-%0d, clamp down %0d, quiesce_req down %0d",
                       p,
                       what,
                       ends_clamp_rise,
                       ends_scan_fall,
                       ends_reset_rise,
                       ends_reset_fall,
                       ends_reset_done_rise,
                       ends_reset_done_fall,
                       ends_clamp_fall,
                       ends_quiesce_fall
                       ));
  end
endfunction

// Take two ends of one partition in any order, in different cycles, and
// check that they carry the two expected results
task ends_expect_pair(int unsigned p, int unsigned first, int unsigned second, string what,
                      output bit first_led);
  blh_top_done_t done[2];
  bit seen;
  first_led = 0;
  env.wait_done(p, 20000, done[0], seen);
  if (!seen) return;
  env.wait_done(p, 20000, done[1], seen);
  if (!seen) return;
  if (done[0].cycle == done[1].cycle) blh_top_log::error({"two ends in one cycle, ", what});
  if (done[0].result == first && done[1].result == second) begin
    first_led = 1;
  end else if (!(done[0].result == second && done[1].result == first)) begin
    blh_top_log::error($sformatf(
                       "%s: ends %0d and %0d, expected %0d and %0d in either order",
                       what,
                       done[0].result,
                       done[1].result,
                       first,
                       second
                       ));
  end
  blh_top_log::info($sformatf(
                    "%s: ends %0d then %0d, %0d cycles apart",
                    what,
                    done[0].result,
                    done[1].result,
                    done[1].cycle - done[0].cycle
                    ));
endtask

// Take the one report of a case and make sure no other follows
task ends_expect_report(int unsigned p, int unsigned code, int unsigned interval, string what);
  blh_top_report_t report;
  bit seen;
  env.wait_report(p, 4000, report, seen);
  if (!seen) begin
    blh_top_log::error($sformatf("partition %0d: no fault report for %s", p, what));
  end else begin
    blh_top_log::check($sformatf("partition %0d fault code of %s", p, what), report.code, code);
    blh_top_log::check($sformatf("partition %0d fault interval of %s", p, what), report.interval,
                       interval);
  end
  env.wait_report(p, 200, report, seen);
  if (seen)
    blh_top_log::error(
        $sformatf("partition %0d: a second fault report, code %0d, for %s", p, report.code, what));
endtask

task ends_write_cost(int unsigned p, int unsigned cost);
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'(cost));
  env.scoreboard.cost[p] = cost;
endtask

task ends_write_budget(int unsigned budget);
  env.apb.write(blh_top_regs::BUDGET, budget);
  env.scoreboard.budget_write(budget);
endtask

// Wait until the partition shifts, up to a limit
task ends_wait_scan(int unsigned p);
  for (int unsigned waited = 0; waited < 4000; waited++) begin
    if (env.part_vif.scan_en[p] && env.part_vif.clamp[p]) return;
    env.wait_cycles(1);
  end
  blh_top_log::error($sformatf("partition %0d never started to shift", p));
endtask

// Pulse sm_test_req and sm_abort of one partition, the abort a number of
// cycles after the request (0 for the same cycle)
task ends_request_abort(int unsigned p, int unsigned delay);
  @(negedge env.sm.vif.clk);
  env.sm.vif.test_req[p] = 1'b1;
  if (delay == 0) env.sm.vif.abort[p] = 1'b1;
  @(negedge env.sm.vif.clk);
  env.sm.vif.test_req[p] = 1'b0;
  env.sm.vif.abort[p] = 1'b0;
  if (delay == 0) return;
  if (delay > 1) env.wait_cycles(delay - 1);
  env.sm.vif.abort[p] = 1'b1;
  @(negedge env.sm.vif.clk);
  env.sm.vif.abort[p] = 1'b0;
endtask

// Write a register at once, starting in the current cycle
task ends_write_now(bit [15:0] addr, bit [31:0] data);
  bit [31:0] unused;
  bit error;
  env.apb.transfer(1, addr, data, 4'hF, unused, error, 0, 1);
  if (error) blh_top_log::error($sformatf("APB write %h = %h refused", addr, data));
endtask

// ---------------------------------------------------------------------------
// Cancels before admission
// ---------------------------------------------------------------------------

// A pending request takes two aborts close together, which end it once
task ends_abort_merge(int unsigned p, int unsigned how);
  string hows[4] = '{
      "sm_abort held for two cycles",
      "two sm_abort pulses two cycles apart",
      "sm_abort, then CMD_ABORT",
      "CMD_ABORT, then sm_abort"
  };
  string what = {"a pending request cancelled by ", hows[how]};
  ends_begin(p, what);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.sm.request(p);
  env.wait_cycles(4);
  ends_check_pending(p, 1, 0, "before the aborts");

  // Send the two aborts
  case (how)
    0: begin
      @(negedge env.sm.vif.clk);
      env.sm.vif.abort[p] = 1'b1;
      env.wait_cycles(2);
      env.sm.vif.abort[p] = 1'b0;
    end
    1: begin
      env.sm.abort(p);
      env.sm.abort(p);
    end
    2: begin
      env.sm.abort(p);
      ends_write_now(blh_top_regs::CMD_ABORT, 32'h1 << p);
    end
    default: begin
      @(negedge env.sm.vif.clk);
      ends_write_now(blh_top_regs::CMD_ABORT, 32'h1 << p);
      env.sm.abort(p);
    end
  endcase
  gap_expect_end(p, MODEL_ABORTED, 0, what);
  ends_no_more(p, 40, what);
  ends_check_pending(p, 0, 0, {"after ", what});
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  env.wait_cycles(40);
  ends_check_untouched(p, 0, what);
  ends_finish(0);
endtask

// A request and an abort in the same cycle: the request is dropped, and the
// abort cancels only a request that was already pending
task ends_same_cycle(int unsigned p, bit pending);
  blh_top_done_t done;
  string what = pending ? "a request and an abort in one cycle behind a pending request" :
      "a request and an abort in one cycle on an idle partition";
  ends_begin(p, what);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  if (pending) begin
    env.sm.request(p);
    env.wait_cycles(4);
  end
  ends_request_abort(p, 0);
  if (pending) begin
    gap_expect_end(p, MODEL_ABORTED, 0, what);
    ends_no_more(p, 40, what);
  end else begin
    ends_no_more(p, 60, what);
  end
  ends_check_pending(p, 0, 0, {"after ", what});

  // Nothing is admitted once the mask clears
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  ends_no_more(p, 80, {"clearing UPDATE_MASK after ", what});
  ends_check_untouched(p, 0, what);
  if (pending) begin
    ends_finish(0);
  end else begin
    // No end at all, so IRQ_STATUS must stay clear
    ends_watching = 0;
    env.wait_cycles(2);
    env.apb.read_check(blh_top_regs::IRQ_STATUS, 0, 32'h3, {"IRQ_STATUS after ", what});
    if (env.sm.vif.irq !== 1'b0) blh_top_log::error({"irq high after ", what});
    env.check_counters();
  end
endtask

// While a CRC report waits to be taken the partition is not eligible. A
// request with a cost above the budget is still refused, and a request
// within it stays pending until an abort cancels it.
task ends_report_waiting(int unsigned p);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  int unsigned cost = env.scoreboard.cost[p];
  int unsigned ready = env.sm.ready_percent;
  string what = "a refusal and a cancel while a CRC report waits";
  gap_program(run);
  ends_begin(p, what);
  env.sm.ready_percent = 0;
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), ~run.expected_crc);
  env.sm.request(p);
  gap_expect_end(p, MODEL_CRC, 0, "a CRC error whose report waits");
  if (env.sm.vif.fault_valid !== 1'b1 || env.sm.vif.fault_partition != p ||
      env.sm.vif.fault_code != MODEL_CRC) begin
    blh_top_log::error($sformatf("partition %0d: the CRC report is not waiting on the port", p));
  end

  // Refuse a request for budget
  ends_write_cost(p, ENDS_REFUSED_COST);
  env.sm.request(p);
  gap_expect_end(p, MODEL_BUDGET, 0, "a refusal while a report waits");
  ends_no_more(p, 20, "a refusal while a report waits");
  ends_write_cost(p, cost);

  // Cancel a pending request from software
  env.sm.request(p);
  env.wait_cycles(20);
  ends_check_pending(p, 1, 0, "while a report waits");
  env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
  gap_expect_end(p, MODEL_ABORTED, 0, "a cancel while a report waits");
  ends_no_more(p, 20, "a cancel while a report waits");
  ends_check_pending(p, 0, 0, "after the cancel");

  // Take the CRC report, which is the only one
  env.sm.ready_percent = ready;
  ends_expect_report(p, MODEL_CRC, 0, "the waiting CRC error");
  ends_no_more(p, 40, what);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  ends_check_untouched(p, 0, what);
  ends_finish(1);
endtask

// A request for a faulted partition stays pending until an abort cancels
// it. The cancel leaves the held outputs alone and does not reach the recover.
task ends_faulted_cancel(int unsigned p);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  string what = "a cancel for a faulted partition";
  gap_program(run);
  ends_begin(p, what);
  gap_fault(p, run);
  ends_check_faulted(p, 1, "after the reset timeout");

  // Cancel a request while faulted
  ends_mark();
  env.sm.request(p);
  env.wait_cycles(20);
  ends_check_pending(p, 1, 0, "while faulted");
  env.sm.abort(p);
  gap_expect_end(p, MODEL_ABORTED, 0, what);
  ends_no_more(p, 40, what);
  ends_check_pending(p, 0, 0, "after the cancel while faulted");
  ends_check_faulted(p, 1, "after the cancel");
  if (!env.part_vif.clamp[p] || !env.part_vif.reset_req[p] || !env.part_vif.quiesce_req[p] ||
      ends_quiesce_rises != 0) begin
    blh_top_log::error($sformatf("partition %0d released its held outputs at the cancel", p));
  end

  // Recover
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  gap_expect_end(p, MODEL_RECOVERED, 1, "CMD_RECOVER after the cancel");
  ends_no_more(p, 20, "CMD_RECOVER after the cancel");
  env.wait_released(p);
  env.disarm(p);
  ends_check_faulted(p, 0, "after CMD_RECOVER");
  ends_check_exit(p, what);
  ends_finish(1);
endtask

// ---------------------------------------------------------------------------
// Aborts and budget writes swept across the admission
// ---------------------------------------------------------------------------

// Unmask a pending request of a sixteen-entry table, whose snapshot copies
// for at least sixteen cycles, and then abort it or write a budget below its
// cost, a growing number of cycles later. Before the admission the request
// ends with no report. During the snapshot the run ends with a report and
// never touches the partition. Once started it ends through the exit with a
// report.
task ends_admission_sweep(int unsigned p, bit budget);
  blh_top_run run = generic_run(p, 16, 1, 1, 2, 0);
  int unsigned hits[3] = '{0, 0, 0};
  int unsigned reached = SWEEP_PENDING;
  int unsigned result = budget ? MODEL_BUDGET : MODEL_ABORTED;
  string what = budget ? "a budget below the cost across the admission" :
      "an abort across the admission";
  gap_program(run);
  ends_begin(p, what);
  for (int unsigned offset = 0; offset < 64 && hits[SWEEP_STARTED] < 2; offset++) begin
    blh_top_done_t done;
    blh_top_report_t report;
    bit seen;
    bit reported;
    bit touched;
    int unsigned phase;
    string step = (budget && offset == 0) ? {what, ", ahead of the unmasking write"} : $sformatf(
        "%s, %0d cycles after the unmasking write", what, budget ? offset - 1 : offset
    );
    env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
    env.arm(run, 0);
    ends_mark();
    env.sm.request(p);
    env.wait_cycles(4);

    // Unmask, then abort or lower the budget. A budget write acts only after
    // its own wait states, so at offset 0 it goes ahead of the unmasking write.
    @(negedge env.part_vif.clk);
    env.part_vif.cfg_stop[p] = 1'b1;
    if (budget && offset == 0) begin
      ends_write_now(blh_top_regs::BUDGET, 1);
      env.scoreboard.budget_write(1);
      ends_write_now(blh_top_regs::UPDATE_MASK, 0);
    end else begin
      ends_write_now(blh_top_regs::UPDATE_MASK, 0);
      env.wait_cycles(budget ? offset - 1 : offset);
      if (budget) begin
        ends_write_now(blh_top_regs::BUDGET, 1);
        env.scoreboard.budget_write(1);
      end else begin
        env.sm.abort(p);
      end
    end
    env.scoreboard.note_abort(p);

    // One end, with a report exactly when the run was admitted
    env.wait_done(p, 4000, done, seen);
    if (seen) blh_top_log::check({"sm_result of ", step}, done.result, result);
    env.wait_report(p, 300, report, reported);
    if (reported) blh_top_log::check({"fault code of ", step}, report.code, result);
    touched = ends_touched || ends_quiesce_rises != 0;
    if (touched) begin
      // An abort before the quiesce acknowledge moves quiesce_req alone
      env.wait_released(p);
      if (ends_touched) ends_check_exit(p, step);
      if (!reported) blh_top_log::error({"no fault report for a run that was started, ", step});
      phase = SWEEP_STARTED;
    end else begin
      phase = reported ? SWEEP_SNAPSHOT : SWEEP_PENDING;
    end
    hits[phase]++;

    // A later abort or write finds the request no earlier in its admission
    if (phase < reached) begin
      blh_top_log::error($sformatf("%s: ended in an earlier phase than the offset before", step));
    end
    if (phase > reached) reached = phase;
    blh_top_log::info($sformatf(
                      "%s: %s",
                      step,
                      touched ? "run started" : reported ? "ended in the snapshot" : "ended pending"
                      ));
    env.disarm(p);
    env.part_vif.cfg_stop[p] = 1'b0;
    if (budget) ends_write_budget(100);
    ends_no_more(p, 20, step);
  end
  blh_top_log::info($sformatf(
                    "%s: %0d ended pending, %0d in the snapshot, %0d started",
                    what,
                    hits[SWEEP_PENDING],
                    hits[SWEEP_SNAPSHOT],
                    hits[SWEEP_STARTED]
                    ));
  if (hits[SWEEP_PENDING] == 0 || hits[SWEEP_SNAPSHOT] == 0 || hits[SWEEP_STARTED] == 0) begin
    blh_top_log::error({"the sweep did not reach every phase, ", what});
  end
  ends_finish(1);
endtask

// ---------------------------------------------------------------------------
// Refusals for budget
// ---------------------------------------------------------------------------

// A request above the budget is refused while UPDATE_MASK passes it over
task ends_refusal_passed_over(int unsigned p);
  int unsigned cost = env.scoreboard.cost[p];
  string what = "a refusal while UPDATE_MASK passes the partition over";
  ends_begin(p, what);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  ends_write_cost(p, ENDS_REFUSED_COST);
  env.sm.request(p);
  gap_expect_end(p, MODEL_BUDGET, 0, what);
  ends_no_more(p, 20, what);
  ends_check_pending(p, 0, 0, {"after ", what});
  ends_write_cost(p, cost);
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  ends_no_more(p, 60, {"clearing UPDATE_MASK after ", what});
  ends_check_untouched(p, 0, what);
  ends_finish(0);
endtask

// A budget written below the cost of a pending request refuses it
task ends_budget_lowered(int unsigned p);
  string what = "a budget written below the cost of a pending request";
  ends_begin(p, what);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.sm.request(p);
  env.wait_cycles(20);
  ends_check_pending(p, 1, 0, "before the budget write");
  ends_write_budget(env.scoreboard.cost[p] - 1);
  gap_expect_end(p, MODEL_BUDGET, 0, what);
  ends_no_more(p, 20, what);
  ends_write_budget(100);
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  ends_no_more(p, 60, {"clearing UPDATE_MASK after ", what});
  ends_check_untouched(p, 0, what);
  ends_finish(0);
endtask

// An abort meets a request that is being refused. In the same cycle the
// request is dropped and nothing ends; later the request ends once, with
// ABORTED or BUDGET.
task ends_abort_meets_refusal(int unsigned p, int unsigned delay);
  blh_top_done_t done;
  bit seen;
  int unsigned cost = env.scoreboard.cost[p];
  string what = $sformatf("an abort %0d cycles after a request above the budget", delay);
  ends_begin(p, what);
  ends_write_cost(p, ENDS_REFUSED_COST);
  ends_request_abort(p, delay);
  if (delay == 0) begin
    ends_no_more(p, 60, what);
  end else begin
    env.wait_done(p, 400, done, seen);
    if (seen && !(done.result inside {MODEL_ABORTED, MODEL_BUDGET})) begin
      blh_top_log::error($sformatf("%s: result %0d, expected ABORTED or BUDGET", what, done.result
                         ));
    end
    if (seen) blh_top_log::info($sformatf("%s: ended with %0d", what, done.result));
    ends_no_more(p, 60, what);
  end
  begin
    blh_top_report_t report;
    env.wait_report(p, 100, report, seen);
    if (seen) blh_top_log::error($sformatf("fault report code %0d after %s", report.code, what));
  end
  ends_check_pending(p, 0, 0, {"after ", what});
  ends_write_cost(p, cost);
  ends_check_untouched(p, 0, what);
  if (delay == 0) begin
    ends_watching = 0;
    env.wait_cycles(2);
    env.apb.read_check(blh_top_regs::IRQ_STATUS, 0, 32'h3, {"IRQ_STATUS after ", what});
    env.check_counters();
  end else begin
    ends_finish(0);
  end
endtask

// A request behind a run, above the budget once PART_COST is raised in mid-run.
// The run keeps the cost it was admitted with, ends with its own result, and
// the request is refused after that end.
task ends_refusal_behind_run(int unsigned p);
  blh_top_run run = generic_run(p, 1, 8, 8, 8, 0);
  int unsigned cost = env.scoreboard.cost[p];
  bit run_first;
  bit [31:0] word;
  string what = "a refusal behind a run";
  gap_program(run);
  ends_begin(p, what);
  env.arm(run);
  env.sm.request(p);
  ends_wait_scan(p);
  ends_write_cost(p, ENDS_REFUSED_COST);
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
  env.apb.read(blh_top_regs::COUNTED, word);
  blh_top_log::check("COUNTED after PART_COST is raised in mid-run", word[15:0], cost);
  ends_check_pending(p, 1, 1, "behind the run");

  // The run's end and the refusal, and no report for either
  ends_expect_pair(p, run.model.outcome(run.expected_crc), MODEL_BUDGET, what, run_first);
  if (!run_first) blh_top_log::error({what, ": the refusal went out before the run's end"});
  begin
    blh_top_report_t report;
    bit seen;
    env.wait_report(p, 200, report, seen);
    if (seen) blh_top_log::error($sformatf("fault report code %0d after %s", report.code, what));
  end
  env.wait_released(p);
  env.scoreboard.check_complete(p);
  env.disarm(p);
  ends_no_more(p, 20, what);
  ends_check_pending(p, 0, 0, {"after ", what});
  ends_write_cost(p, cost);
  ends_check_exit(p, what);
  ends_finish(0);
endtask

// ---------------------------------------------------------------------------
// Snapshot refusals
// ---------------------------------------------------------------------------

// Snapshot ends that the run model predicts: a divider that is not a
// multiple of the largest ratio, five pulses, CONFIG ahead of CRC, and
// CONTROL bits 31 to 25 under the CRC
task ends_snapshot_error(int unsigned p, int unsigned kind);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  bit [31:0] crc;
  int unsigned expected;
  string kinds[5] = '{
      "divider 3 with a 1:2 domain",
      "five capture pulses",
      "ratio code 3 and a wrong EXPECTED_CRC",
      "CONTROL bits 31 to 25 left out of EXPECTED_CRC",
      "CONTROL bits 31 to 25 in EXPECTED_CRC"
  };
  string what = kinds[kind];
  gap_program(run);
  crc = run.expected_crc;

  // Make the setting illegal after the goldens are computed
  case (kind)
    0: begin
      run.cfg.ratio_code[1] = 1;
      run.cfg.divider = 3;
    end
    1: run.cfg.pulses[0] = 5;
    2: begin
      run.cfg.ratio_code[0] = 3;
      crc = ~crc;
    end
    default: begin
      // Commit entry 0 again with the stored-only bits set
      blh_crc32c_model model = new();
      bit [31:0] control = run.entries[0].control_word() | 32'hFE00_0000;
      for (int unsigned offset = 0; offset < 'h10; offset += 4) begin
        env.apb.write(blh_top_regs::table_part(p, 0, offset), run.entries[0].part_word(offset));
        model.add_word(run.entries[0].part_word(offset));
      end
      env.apb.write(blh_top_regs::table_part(p, 0, 'h10), control);
      env.apb.read_check(blh_top_regs::table_part(p, 0, 'h10), control, '1,
                         "CONTROL with bits 31 to 25 set");
      model.add_word(control);
      if (kind == 4) crc = model.result();
      if (model.result() == run.expected_crc) begin
        blh_top_log::error("the CRC does not change with CONTROL bits 31 to 25");
      end
    end
  endcase
  env.program_config(run);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), crc);
  expected = (kind >= 3) ? ((kind == 3) ? MODEL_CRC : run.model.result) : run.model.outcome(crc);
  blh_top_log::check({"model result of ", what}, expected,
                     (kind == 4) ? MODEL_PASS : (kind == 3) ? MODEL_CRC : MODEL_CONFIG);
  ends_begin(p, what);
  if (kind == 4) env.arm(run);
  env.sm.request(p);
  gap_expect_end(p, expected, expected != MODEL_PASS, what);
  ends_no_more(p, 20, what);
  if (kind == 4) begin
    env.wait_released(p);
    env.scoreboard.check_complete(p);
    env.disarm(p);
    ends_check_exit(p, what);
  end else begin
    ends_check_untouched(p, 0, what);
  end
  ends_finish(expected != MODEL_PASS);
  if (kind >= 3) env.write_entry(p, 0, run.entries[0]);
endtask

// ---------------------------------------------------------------------------
// A cancel behind a run whose result is fixed
// ---------------------------------------------------------------------------

// An abort in the cycle of a failing run's sm_done leaves the run's FAIL
// and its report, and cancels the request behind the run in a later cycle.
// The report is held back, so the request cannot be admitted first.
task ends_cancel_behind_fail(int unsigned p);
  blh_top_run run = generic_run(p, 1, 2, 2, 4, 0);
  blh_top_done_t done;
  bit seen;
  int unsigned ready = env.sm.ready_percent;
  int unsigned result;
  longint unsigned fail_cycle = 0;
  string what = "an abort in the cycle of a failing run's sm_done";
  run.golden_flip[0] = 1'b1;
  gap_program(run);
  blh_top_log::check("model result of the failing run", run.model.outcome(run.expected_crc),
                     MODEL_FAIL);
  ends_begin(p, what);
  env.sm.ready_percent = 0;
  env.arm(run);
  env.sm.request(p);
  ends_wait_scan(p);
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);

  // Abort in the sm_done cycle
  for (int unsigned waited = 0; waited < 20000 && !env.sm.vif.done[p]; waited++) begin
    env.wait_cycles(1);
  end
  if (env.sm.vif.done[p]) begin
    env.sm.vif.abort[p] = 1'b1;
    fail_cycle = env.cycle();
    @(negedge env.sm.vif.clk);
    env.sm.vif.abort[p] = 1'b0;
  end
  env.wait_done(p, 10, done, seen);
  if (seen) blh_top_log::check({"sm_result of the run, ", what}, done.result, MODEL_FAIL);
  env.wait_done(p, 400, done, seen);
  if (seen) blh_top_log::check({"sm_result of the cancel, ", what}, done.result, MODEL_ABORTED);
  ends_no_more(p, 40, what);
  if (ends_done_cycles.size() == 2) begin
    blh_top_log::info($sformatf(
                      "%s: the cancel came %0d cycles after the run's end",
                      what,
                      ends_done_cycles[1] - ends_done_cycles[0]
                      ));
    if (ends_done_cycles[0] != fail_cycle) begin
      blh_top_log::error({"the run's end was not the first, ", what});
    end
  end
  ends_result(p, result);
  blh_top_log::check({"RESULT after ", what}, result, MODEL_ABORTED);

  // Only the run gives a report
  env.sm.ready_percent = ready;
  ends_expect_report(p, MODEL_FAIL, run.model.lowest_fail(), what);
  env.wait_released(p);
  env.scoreboard.check_complete(p);
  env.disarm(p);
  drain_fail_log();
  ends_check_pending(p, 0, 0, {"after ", what});
  ends_check_exit(p, what);
  ends_finish(1);
endtask

// ---------------------------------------------------------------------------
// ACK_STUCK
// ---------------------------------------------------------------------------

// Check the cycle of the expiry end that ends_watch saw as sm_done number index
function void ends_check_expiry(string what, longint unsigned change, int unsigned index,
                                int unsigned timeout, bit before_request = 0);
  longint unsigned done_at = (index < ends_done_cycles.size()) ? ends_done_cycles[index] : 0;
  check_expiry(what, change, done_at, timeout, before_request);
endfunction

function void ends_stick_fence(int unsigned p, bit stuck);
  blh_tb_handshake_knobs_t fence = HANDSHAKE_DEFAULT;
  fence.never_fall = stuck;
  gap_set_fence(p, fence);
endfunction

// After a release whose quiesce_ack stays high: mission values with the
// acknowledge still high, in service and not faulted
task ends_check_stuck_release(int unsigned p, string what);
  bit [31:0] word;
  if (env.part_vif.quiesce_ack[p] !== 1'b1) begin
    blh_top_log::error($sformatf("partition %0d: quiesce_ack fell, %s", p, what));
  end
  ends_check_exit(p, what);
  env.apb.read(blh_top_regs::OUT_OF_SERVICE, word);
  blh_top_log::check($sformatf("OUT_OF_SERVICE[%0d] after %s", p, what), word[p], 0);
  env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), word);
  blh_top_log::check($sformatf("partition %0d STATUS after %s", p, what), word[6:0], 0);
  ends_check_faulted(p, 0, {"after ", what});
endtask

// A quiesce_ack that stays high after the release ends a passing run with
// ACK_STUCK once QUIESCE_TIMEOUT has run out. The next request, with the
// acknowledge still high, ends with ACK_STUCK before quiesce_req rises, and
// once the acknowledge falls a run passes.
task ends_ack_stuck_release(int unsigned p);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  string what = "a quiesce_ack that stays high after the release";
  gap_program(run);
  ends_begin(p, what);
  ends_stick_fence(p, 1);
  env.arm(run);
  env.sm.request(p);
  gap_expect_end(p, MODEL_ACK_STUCK, 1, what);
  env.scoreboard.check_complete(p);
  env.disarm(p);
  ends_check_stuck_release(p, what);

  // Time the release wait from the fall of quiesce_req
  ends_check_expiry(what, ends_quiesce_fall, 0, GAP_QUIESCE_TIMEOUT);

  // Request again with the acknowledge still high
  ends_mark();
  env.sm.request(p);
  gap_expect_end(p, MODEL_ACK_STUCK, 1, "a request with quiesce_ack still high");
  ends_no_more(p, 20, "a request with quiesce_ack still high");
  ends_check_untouched(p, 0, "a request with quiesce_ack still high");

  // Let the acknowledge fall; the partition runs again
  ends_stick_fence(p, 0);
  env.wait_released(p);
  env.run_and_check(run);
  ends_finish(1);
endtask

// An abort of a run whose release will stick. In the release wait the abort
// comes in time but leaves ACK_STUCK, and it cancels the request behind the
// run. During the scan the abort exit runs and the release wait still
// expires with ACK_STUCK.
task ends_ack_stuck_abort(int unsigned p, bit in_release);
  blh_top_run run = generic_run(p, 1, 2, 2, 4, 0);
  bit run_first;
  string what = in_release ? "an abort in a release wait that sticks, with a request behind" :
      "an abort in the scan of a run whose release sticks";
  gap_program(run);
  ends_begin(p, what);
  ends_stick_fence(p, 1);
  env.arm(run, 0);
  env.sm.request(p);
  ends_wait_scan(p);
  if (in_release) begin
    env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
    for (int unsigned waited = 0; waited < 20000 && env.part_vif.quiesce_req[p]; waited++) begin
      env.wait_cycles(1);
    end
    env.sm.abort(p);
    ends_expect_pair(p, MODEL_ACK_STUCK, MODEL_ABORTED, what, run_first);
    if (!run_first) blh_top_log::info({what, ": the cancel went out before the run's end"});
    ends_expect_report(p, MODEL_ACK_STUCK, 0, what);
    env.scoreboard.check_complete(p);
    ends_check_pending(p, 0, 0, {"after ", what});
  end else begin
    env.part_vif.cfg_stop[p] = 1'b1;
    env.scoreboard.note_abort(p);
    env.sm.abort(p);
    gap_expect_end(p, MODEL_ACK_STUCK, 1, what);
    ends_check_expiry(what, ends_quiesce_fall, 0, GAP_QUIESCE_TIMEOUT);
  end
  ends_no_more(p, 20, what);
  ends_check_stuck_release(p, what);
  ends_stick_fence(p, 0);
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  ends_finish(1);
endtask

// A recover whose release sticks ends with ACK_STUCK after a completed
// reset, and leaves the partition no longer faulted, so a run passes after it
task ends_ack_stuck_recover(int unsigned p);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  string what = "CMD_RECOVER whose release sticks";
  gap_program(run);
  ends_begin(p, what);
  gap_fault(p, run);
  env.disarm(p);
  ends_check_faulted(p, 1, "after the reset timeout");

  // Recover into a release that sticks
  gap_set_reset(p, HANDSHAKE_DEFAULT);
  ends_stick_fence(p, 1);
  env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
  gap_expect_end(p, MODEL_ACK_STUCK, 1, what);
  ends_check_expiry(what, ends_quiesce_fall, 1, GAP_QUIESCE_TIMEOUT);
  ends_no_more(p, 20, what);
  ends_check_stuck_release(p, what);

  // Let the acknowledge fall; the partition runs again
  ends_stick_fence(p, 0);
  env.wait_released(p);
  env.run_and_check(run);
  ends_finish(1);
endtask

// A reset_done that is high from before the exit's reset request. The wait
// for it to fall expires with RESET_TIMEOUT and holds the partition faulted,
// as the Timeouts table gives it, and a recover completes once it falls.
// With reset_done low, reset_req would rise se_depth + 1 cycles after
// scan_en falls, and the wait is timed from that cycle.
task ends_reset_done_high(int unsigned p);
  blh_tb_handshake_knobs_t reset = HANDSHAKE_DEFAULT;
  blh_top_run run = generic_run(p, 1, 4, 4, 6, 0);
  int unsigned result;
  string what = "a reset_done high before the exit's reset request";
  gap_program(run);
  ends_begin(p, what);
  env.arm(run);
  env.sm.request(p);
  for (int unsigned waited = 0; waited < 20000 && env.scoreboard.shift_index[p] < 6; waited++) begin
    env.wait_cycles(1);
  end
  reset.stuck_high = 1'b1;
  gap_set_reset(p, reset);
  gap_expect_end(p, MODEL_RESET_TIMEOUT, 1, what);
  ends_check_expiry(what, (ends_scan_en_fall == 0) ? 0 : ends_scan_en_fall + run.cfg.se_depth + 1,
                    0, GAP_RESET_TIMEOUT, 1);
  ends_no_more(p, 20, what);
  env.scoreboard.check_complete(p);
  ends_result(p, result);
  if (result == MODEL_RESET_TIMEOUT) begin
    if (!env.part_vif.clamp[p] || !env.part_vif.quiesce_req[p] || env.part_vif.reset_req[p] ||
        env.part_vif.scan_en[p]) begin
      blh_top_log::error($sformatf("partition %0d did not hold its outputs after %s", p, what));
    end
    ends_check_faulted(p, 1, {"after ", what});

    // Let reset_done fall and recover
    gap_set_reset(p, HANDSHAKE_DEFAULT);
    env.wait_cycles(10);
    env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
    gap_expect_end(p, MODEL_RECOVERED, 1, {"CMD_RECOVER after ", what});
  end else begin
    gap_set_reset(p, HANDSHAKE_DEFAULT);
  end
  env.wait_released(p);
  env.disarm(p);
  ends_check_faulted(p, 0, "after the recover");
  ends_check_exit(p, what);
  ends_finish(1);
endtask

// ---------------------------------------------------------------------------
// Lock
// ---------------------------------------------------------------------------

// Once locked, the TAP can neither request nor cancel, and APB commands
// still can. A locked PART_COST write is refused, so a request is not
// refused on the cost it tried to write.
task ends_lock(int unsigned p);
  blh_top_run run = generic_run(p, 1, 1, 1, 2, 0);
  string what = "commands under the lock";
  gap_program(run);
  ends_begin(p, what);
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.apb.write(blh_top_regs::LOCK, ENDS_LOCK_KEY);
  env.apb.read_check(blh_top_regs::LOCK, 1, 32'h1, "LOCK after the key");
  env.apb.write(blh_top_regs::part_cost(p), 32'h100 | ENDS_REFUSED_COST, 1);
  env.apb.read_check(blh_top_regs::part_cost(p), 32'h100 | env.scoreboard.cost[p], '1,
                     "PART_COST after a locked write");

  // A TAP request is refused
  env.tap.reset();
  env.tap.write(blh_top_regs::CMD_START, 32'h1 << p, 1);
  ends_no_more(p, 20, "a locked TAP CMD_START");
  ends_check_pending(p, 0, 0, "after a locked TAP CMD_START");

  // An APB request is taken, a TAP abort refused and an APB abort cancels it
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
  env.wait_cycles(4);
  ends_check_pending(p, 1, 0, "after an APB CMD_START under the lock");
  env.tap.write(blh_top_regs::CMD_ABORT, 32'h1 << p, 1);
  ends_no_more(p, 20, "a locked TAP CMD_ABORT");
  ends_check_pending(p, 1, 0, "after a locked TAP CMD_ABORT");
  env.tap.stop();
  env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
  gap_expect_end(p, MODEL_ABORTED, 0, "an APB CMD_ABORT under the lock");
  ends_no_more(p, 20, what);
  ends_check_pending(p, 0, 0, "after an APB CMD_ABORT under the lock");
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  ends_check_untouched(p, 0, what);

  // The run keeps its cost and passes
  env.run_and_check(run);
  ends_finish(0);
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------

task run_end_cancels();
  int unsigned p = GENERIC_PART;
  int unsigned far = PARTS - 1;
  program_globals();
  env.apb.strict_waits = 0;
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h3);
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, GAP_QUIESCE_TIMEOUT);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, GAP_RESET_TIMEOUT);

  // Cancels before the admission
  for (int unsigned how = 0; how < 4; how++) ends_abort_merge(far, how);
  ends_same_cycle(far, 0);
  ends_same_cycle(far, 1);
  ends_report_waiting(p);
  ends_faulted_cancel(p);
  ends_admission_sweep(p, 0);

  // Refusals for budget
  ends_refusal_passed_over(far);
  ends_budget_lowered(far);
  for (int unsigned delay = 0; delay < 4; delay++) ends_abort_meets_refusal(far, delay);
  ends_refusal_behind_run(p);
  ends_admission_sweep(p, 1);

  // Snapshot refusals
  for (int unsigned kind = 0; kind < 5; kind++) ends_snapshot_error(p, kind);

  // A cancel behind a run whose result is fixed
  ends_cancel_behind_fail(p);

  // ACK_STUCK ends
  ends_ack_stuck_release(p);
  ends_ack_stuck_abort(p, 1);
  ends_ack_stuck_abort(p, 0);
  ends_ack_stuck_recover(p);
  ends_reset_done_high(p);

  // The lock goes last, because only a reset clears it
  ends_lock(p);
  blh_top_log::info($sformatf("%0d cases run", ends_cases));
endtask
