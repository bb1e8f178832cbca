// Fail-log stall and rerun limit timing tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_diag_limits(output bit handled);
  handled = 1;
  case (name)
    "diag_rerun_limit_exit": diag_rerun_limit_exit();
    "diag_stall_ratio": diag_stall_ratio();
    default: handled = 0;
  endcase
endtask

// Exit of one run at the partition ports, from the last fall of scan_en to
// the rise of reset_req
typedef struct {
  bit seen;
  longint unsigned fall;
  longint unsigned rise;
  longint unsigned high_cycles;
  longint unsigned quiet_cycles;
  bit reset_done;
  bit cells;
} limit_exit_t;

// One load of a watched run with its delay against the capture-window timing
typedef struct {
  blh_model_pass_e pass;
  int unsigned interval;
  int unsigned pattern;
  longint unsigned cycle;
  int stall;
} limit_load_t;

limit_exit_t limit_exit;
limit_load_t limit_loads[$];
bit limit_following;

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

// Follow partition p until its reset_req rises
task limit_watch_exit(int unsigned p);
  bit scan_q = env.part_vif.scan_en[p];
  bit reset_q = env.part_vif.reset_req[p];
  longint unsigned high_start = env.cycle();
  longint unsigned last_shift = env.cycle();
  limit_exit = '{default: 0};
  for (int unsigned count = 0; count < 400_000; count++) begin
    longint unsigned now;
    env.wait_cycles(1);
    now = env.cycle();
    if (env.part_vif.scan_en[p] && !scan_q) high_start = now;
    if (!env.part_vif.scan_en[p] && scan_q) begin
      limit_exit.fall = now;
      limit_exit.high_cycles = now - high_start;
      limit_exit.quiet_cycles = now - last_shift;
    end
    if (env.part_vif.shift_pulse[p]) last_shift = now;
    if (env.part_vif.reset_req[p] && !reset_q) begin
      limit_exit.rise = now;
      limit_exit.reset_done = env.part_vif.reset_done[p];
      limit_exit.cells = env.part_vif.cell_scan_en[p];
      limit_exit.seen = 1;
      return;
    end
    scan_q  = env.part_vif.scan_en[p];
    reset_q = env.part_vif.reset_req[p];
  end
endtask

// Check the exit that limit_watch_exit saw: reset_req exactly depth + 1
// cycles after the fall of scan_en, with reset_done low
function void limit_check_exit(string what, int unsigned depth);
  int gap = int'(limit_exit.rise - limit_exit.fall);
  if (!limit_exit.seen || limit_exit.fall == 0) begin
    blh_top_log::error($sformatf("%s: no scan_en fall and reset_req rise seen", what));
    return;
  end
  blh_top_log::info($sformatf(
                    "%s: scan_en fell in cycle %0d after %0d cycles high, reset_req rose in cycle %0d, %0d cycles later (depth %0d)",
                    what,
                    limit_exit.fall,
                    limit_exit.high_cycles,
                    limit_exit.rise,
                    gap,
                    depth
                    ));
  if (limit_exit.reset_done) begin
    blh_top_log::error($sformatf(
                       "%s: reset_done high as reset_req rose, so no exact exit applies", what));
  end
  if (limit_exit.cells)
    blh_top_log::error($sformatf("%s: scan cells saw 1 as reset_req rose", what));
  if (gap != int'(depth) + 1) begin
    blh_top_log::error($sformatf(
                       "%s: reset_req rose %0d cycles after part_scan_en fell, depth %0d needs exactly %0d (N + 1)",
                       what,
                       gap,
                       depth,
                       depth + 1
                       ));
  end
endfunction

// Record every load of a run at partition p with its delay against the
// model's capture-window timing, until limit_following clears
task limit_follow_loads(int unsigned p, blh_run_model model);
  blh_timing_model timing = new();
  int unsigned gap;
  int unsigned index = 0;
  longint unsigned load_end = 0;
  timing.from_config(model.cfg);
  gap = timing.next_shift();
  limit_loads.delete();
  while (limit_following) begin
    env.wait_cycles(1);
    if (!env.part_vif.shift_pulse[p]) continue;
    if (index < model.shifts.size()) begin
      blh_model_shift_t item = model.shifts[index];
      if (item.shift == 0 && index > 0) begin
        limit_load_t load;
        load.pass = item.pass;
        load.interval = item.interval;
        load.pattern = item.pattern;
        load.cycle = env.cycle();
        load.stall = int'(env.cycle() - load_end) - int'(gap);
        limit_loads.push_back(load);
      end
      if (item.shift == model.cfg.chain_length - 1) load_end = env.cycle();
    end
    index++;
  end
endtask

// First multiple of step at or above value
function int unsigned limit_round_up(int unsigned value, int unsigned step);
  return ((value + step - 1) / step) * step;
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A rerun cut by RERUN_LIMIT while it waits for a full log exits with
// reset_req exactly N + 1 cycles after scan_en falls, at every depth
// (Scan-enable pipeline, Fail log, Diagnosis)
task diag_rerun_limit_exit();
  blh_top_run  fill;
  int unsigned p = GENERIC_PART;
  int unsigned stall_limit = 10;
  int unsigned rerun_limit = 200;
  int unsigned entries;
  int unsigned dropped;
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  diag_start_threads(0, 0);

  // Fill the log with sixteen interval records; the fill's own exit is a normal one at depth 0
  blh_top_log::info("fill: sixteen one-pattern intervals of length 2, every golden wrong");
  fill = generic_run(p, 16, 1, 1, 2, 0);
  fill.golden_flip = 16'hFFFF;
  diag_program(fill);
  diag_expect_bitmap(fill, 16'hFFFF);
  diag_arm(fill);
  fork
    limit_watch_exit(p);
  join_none
  env.sm.request(p);
  diag_wait_end(fill, MODEL_FAIL);
  limit_check_exit("normal exit of the fill run", 0);
  diag_check_end(fill, MODEL_FAIL, 0);
  diag_wait_entries(16, 400);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.dropped after filling the log", dropped, 0);
  diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS after filling the log");

  // Set the limits of the case
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, stall_limit);
  env.apb.write(blh_top_regs::RERUN_LIMIT, rerun_limit);

  for (int unsigned depth = 0; depth <= 3; depth++) begin
    blh_top_run run;
    string what = $sformatf("depth %0d", depth);
    longint unsigned span;
    bit [31:0] timing_word;

    // Build one interval of two patterns with a wrong golden, divider 1
    run = generic_run(p, 1, 2, 2, 2, 0);
    run.cfg.divider = 1;
    run.cfg.dead_pre = 1;
    run.cfg.dead_post = 1;
    run.cfg.se_depth = depth;
    run.cfg.diag_en = 1'b1;
    run.golden_flip = 16'h1;
    diag_program(run);
    diag_expect_bitmap(run, 16'h1);
    timing_word = run.cfg.reg_word(blh_top_regs::TIMING);
    blh_top_log::check({what, ": model records of the run"}, run.model.records.size(), 3);
    blh_top_log::info($sformatf(
                      "%s: TIMING %h, stall limit %0d, rerun limit %0d, log full, reset_done low",
                      what,
                      timing_word,
                      stall_limit,
                      rerun_limit
                      ));

    // Run until the rerun starts, then free the cut rerun from the load-length checks
    diag_arm(run);
    fork
      limit_watch_exit(p);
    join_none
    env.sm.request(p);
    for (int unsigned waited = 0; waited < 20000 && diag_first_rerun[p] == 0; waited++) begin
      env.wait_cycles(1);
    end
    if (diag_first_rerun[p] == 0) blh_top_log::error({what, ": the rerun never started"});
    env.part_vif.cfg_stop[p] = 1'b1;
    diag_wait_end(run, MODEL_FAIL, 0, 20000);
    env.part_vif.cfg_stop[p] = 1'b0;

    // Check that the rerun was held for the log when its limit cut it
    span = limit_exit.rise - diag_first_rerun[p];
    blh_top_log::info($sformatf(
                      "%s: reset_req %0d cycles after the first rerun shift, last shift %0d cycles before the fall",
                      what,
                      span,
                      limit_exit.quiet_cycles
                      ));
    if (span + 100 < rerun_limit || span > rerun_limit + 64) begin
      blh_top_log::error(
          $sformatf(
          "%s: exit %0d cycles after the rerun started, rerun limit %0d", what, span, rerun_limit));
    end
    if (limit_exit.high_cycles < 16 || limit_exit.quiet_cycles < 16) begin
      blh_top_log::error($sformatf(
                         "%s: scan_en high %0d cycles and no shift for %0d cycles before the exit, so the rerun was not held for the log",
                         what,
                         limit_exit.high_cycles,
                         limit_exit.quiet_cycles
                         ));
    end
    // Check the exit cycle
    limit_check_exit({what, ": exit after the rerun limit"}, depth);

    // Check the result, the dropped normal-pass record and the discarded rerun records
    diag_check_end(run, MODEL_FAIL, 1);
    diag_log_status(entries, dropped);
    blh_top_log::check({what, ": FAILLOG_STATUS.entries"}, entries, 16);
    blh_top_log::check({what, ": FAILLOG_STATUS.dropped"}, dropped, depth + 1);
    diag_check_irq(32'h19, 32'h19, {what, ": IRQ_STATUS done, log drop and rerun overflow"});
  end

  // Drain the log: the fill records only
  diag_log.delete();
  diag_empty_log();
  diag_compare("log after the rerun limits", p, diag_log, fill.model.records, 16);
  env.apb.write(blh_top_regs::RERUN_LIMIT, 32'hFF_FFFF);
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, 32'h100);
  diag_stop_threads();
  env.check_counters();
endtask

// With a 1:2 or 1:4 domain, a load held for a record waits LOG_STALL_LIMIT
// held cycles, and then the first cycle that ends at an edge of every domain
// (Fail log, Clock pulses)
task diag_stall_ratio();
  blh_top_run fill;
  int unsigned p = GENERIC_PART;
  int unsigned ratios[$] = '{1, 2, 2, 4, 4};
  int unsigned limits[$] = '{139, 139, 6, 139, 6};
  int unsigned entries;
  int unsigned dropped;
  int unsigned drops_seen;
  program_globals();
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);

  // Fill the log with sixteen interval records
  blh_top_log::info("fill: sixteen failing intervals, log not drained");
  fill = generic_run(p, 16, 1, 1, 3, 0);
  fill.golden_flip = 16'hFFFF;
  fill.compute();
  env.program_config(fill);
  env.program_table(fill);
  diag_expect_bitmap(fill, 16'hFFFF);
  env.arm(fill, 1);
  env.sm.request(p);
  diag_wait_end(fill, MODEL_FAIL);
  diag_check_end(fill, MODEL_FAIL, 0);
  diag_wait_entries(16, 400);
  diag_log_status(entries, dropped);
  blh_top_log::check("FAILLOG_STATUS.dropped after filling the log", dropped, 0);
  diag_check_irq(32'h5, 32'h1D, "IRQ_STATUS after filling the log");
  drops_seen = 0;

  foreach (ratios[i]) begin
    blh_top_run run;
    int unsigned ratio = ratios[i];
    int unsigned limit = limits[i];
    int unsigned held = 0;
    int unsigned expected_stall = limit_round_up(limit, ratio);
    string what = $sformatf("1:%0d, stall limit %0d", ratio, limit);

    // Build two intervals of three patterns with interval 0 failing. The
    // long dead times start the held load well after one round trip.
    run = generic_run(p, 2, 3, 3, 4, 0);
    run.cfg.divider = (ratio == 1) ? 2 : ratio;
    run.cfg.dead_pre = 8;
    run.cfg.dead_post = 10;
    run.cfg.pulses[0] = 2;
    run.cfg.ratio_code[DOMAINS-1] = (ratio == 4) ? 2 : ((ratio == 2) ? 1 : 0);
    if (ratio == 4 && DOMAINS > 2) run.cfg.ratio_code[1] = 1;
    run.golden_flip = 16'h1;
    run.compute();
    env.program_config(run);
    env.program_table(run);
    env.apb.write(blh_top_regs::LOG_STALL_LIMIT, limit);
    diag_expect_bitmap(run, 16'h1);
    blh_top_log::info($sformatf(
                      "%s: divider %0d, ratio codes %p, %0d cycles from a load's last shift to the next load, held load expected %0d cycles late",
                      what,
                      run.cfg.divider,
                      run.cfg.ratio_code,
                      run.model.overhead() + int'(run.cfg.divider),
                      expected_stall
                      ));

    // Run with the loads followed against the model's timing
    env.arm(run, 1);
    limit_following = 1;
    fork
      limit_follow_loads(p, run.model);
    join_none
    env.sm.request(p);
    diag_wait_end(run, MODEL_FAIL);
    limit_following = 0;
    env.wait_cycles(2);

    // The load after the one that completes interval 0 is held for the record
    foreach (limit_loads[j]) begin
      limit_load_t load = limit_loads[j];
      bit is_held = load.pass == PASS_NORMAL && load.interval == 1 && load.pattern == 1;
      int expected = is_held ? int'(expected_stall) : 0;
      blh_top_log::info($sformatf(
                        "%s: load of pass %0d interval %0d pattern %0d in cycle %0d, %0d cycles late, expected %0d",
                        what,
                        load.pass,
                        load.interval,
                        load.pattern,
                        load.cycle,
                        load.stall,
                        expected
                        ));
      if (is_held) held++;
      if (load.stall != expected) begin
        blh_top_log::error($sformatf(
                           "%s: load of interval %0d pattern %0d started %0d cycles late, expected %0d (%0d held cycles, then the next edge of every domain)",
                           what,
                           load.interval,
                           load.pattern,
                           load.stall,
                           expected,
                           limit
                           ));
      end
    end
    blh_top_log::check({what, ": loads seen after the first"}, limit_loads.size(),
                       run.total_patterns());
    blh_top_log::check({what, ": loads held for the record"}, held, 1);

    // Check the result and the dropped record
    diag_check_end(run, MODEL_FAIL, 0);
    diag_log_status(entries, dropped);
    drops_seen++;
    blh_top_log::check({what, ": FAILLOG_STATUS.entries"}, entries, 16);
    blh_top_log::check({what, ": FAILLOG_STATUS.dropped"}, dropped, drops_seen);
    diag_check_irq(32'h9, 32'h19, {what, ": IRQ_STATUS done and log drop"});
  end

  // Drain the log: the fill records only
  diag_log.delete();
  diag_empty_log();
  diag_compare("log after the drops", p, diag_log, fill.model.records, 16);
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, 32'h100);
  env.check_counters();
endtask
