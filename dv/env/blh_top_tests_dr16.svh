// Fabric round-trip tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_dr16(output bit handled);
  handled = 1;
  case (name)
    "dr16_recover_admit": dr16_recover_admit();
    "dr16_budget_spacing": dr16_budget_spacing();
    default: handled = 0;
  endcase
endtask

localparam int unsigned ROUND_TRIP = blh_pkg::FABRIC_ROUND_TRIP;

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
  recover_admit_round(p, 0, 8 + 2 * ROUND_TRIP, 1, 1);

  // One cycle after the internal reset has lifted, while the stages refill
  for (int unsigned offset = 4; offset <= 4 + ROUND_TRIP; offset += ROUND_TRIP / 2) begin
    recover_admit_round(p, offset, 1, 1, 0);
  end
  env.apb.strict_waits = 1;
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
