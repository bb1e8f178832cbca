// Reset and timeout phases of the random regression, included in blh_top_tests

localparam int unsigned TRAFFIC_RESET_WARM = 0;
localparam int unsigned TRAFFIC_RESET_POR = 1;
localparam int unsigned TRAFFIC_RESET_TAP = 2;
localparam int unsigned TIMEOUT_QUIESCE = 0;
localparam int unsigned TIMEOUT_RESET = 1;

// Settings written again after every reset that clears them
int unsigned traffic_timer_period;
int unsigned traffic_quiesce_timeout;
int unsigned traffic_reset_timeout;

// Background readers pause while set, and report an access in flight
bit traffic_quiet;
bit traffic_status_busy;
bit traffic_tap_busy;
int unsigned traffic_result_busy;

// Timeout cases: the partition, the end it may take next, and a recovery due
bit traffic_timeout_part[PARTS];
int unsigned traffic_timeout_expect[PARTS];
bit traffic_recover_due[PARTS];
bit traffic_reports_lossy;

// Handshake history for choosing the reset moment
longint unsigned traffic_edge_cycle[PARTS];
bit traffic_reset_seen[PARTS];
bit [4:0] traffic_ports_q[PARTS];

// Segment bookkeeping and counts
int unsigned traffic_segment_base[PARTS];
int unsigned traffic_timeout_hits[2];
int unsigned traffic_timeout_misses;
int unsigned traffic_recovered[PARTS];
int unsigned traffic_resets_done[3];
int unsigned traffic_reset_recoveries;

// Write the global settings and every partition's cost
task traffic_program_globals();
  bit [31:0] mask = 0;
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'(traffic_hold_limit));
  env.apb.write(blh_top_regs::LOG_STALL_LIMIT, 32'hFFFF);
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);
  env.apb.write(blh_top_regs::QUIESCE_TIMEOUT, traffic_quiesce_timeout);
  env.apb.write(blh_top_regs::RESET_TIMEOUT, traffic_reset_timeout);
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    env.apb.write(blh_top_regs::part_cost(p), (traffic_prio[p] << 8) | traffic_cost[p]);
  end
  traffic_write_budget(traffic_random_budget());
  env.apb.write(blh_top_regs::PERIODIC_MASK, traffic_periodic_mask);
  env.apb.write(blh_top_regs::TIMER_PERIOD, traffic_timer_period);
endtask

// Follow the handshake ports for the choice of a reset moment
task traffic_follow_ports();
  while (traffic_tracking) begin
    env.wait_cycles(1);
    foreach (traffic_parts[i]) begin
      int unsigned p = traffic_parts[i];
      bit [4:0] ports = {
        env.part_vif.quiesce_req[p],
        env.part_vif.quiesce_ack[p],
        env.part_vif.clamp[p],
        env.part_vif.reset_req[p],
        env.part_vif.reset_done[p]
      };
      if (ports != traffic_ports_q[p]) traffic_edge_cycle[p] = env.cycle();
      if (ports[4] && !traffic_ports_q[p][4]) traffic_reset_seen[p] = 0;
      if (ports[1]) traffic_reset_seen[p] = 1;
      traffic_ports_q[p] = ports;
    end
  end
endtask

// Return 1 when no partition is at a handshake edge, so the ports at the
// freeze say which partitions are out of service: exactly those with clamp
// high. A quiesce wait or a release in progress could go either way.
function bit traffic_reset_moment(output bit any_clamped);
  any_clamped = 0;
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (env.cycle() - traffic_edge_cycle[p] < 6) return 0;
    if (env.part_vif.quiesce_req[p] && !env.part_vif.clamp[p]) return 0;
    if (env.part_vif.clamp[p] && traffic_reset_seen[p] && !env.part_vif.reset_req[p]) return 0;
    if (env.part_vif.clamp[p]) any_clamped = 1;
  end
  return 1;
endfunction

// ---------------------------------------------------------------------------
// Run ends of the phases
// ---------------------------------------------------------------------------

// Close the open fail-log records of p's run
function void traffic_close_records(int unsigned p, int unsigned state);
  foreach (traffic_records[p][i]) begin
    if (traffic_records[p][i].state == RECORD_OPEN) traffic_records[p][i].state = state;
  end
endfunction

// Take a timeout or recovery end of p; return 1 when it was one
function bit traffic_phase_end(int unsigned p, blh_top_done_t done, bit run_end,
                               blh_top_run version);
  traffic_report_t report;
  report.code = done.result;
  report.interval = 0;
  report.alt_interval = 0;
  report.required = !traffic_reports_lossy;
  report.cycle = env.cycle();
  case (done.result)
    MODEL_QUIESCE_TIMEOUT: begin
      if (traffic_timeout_expect[p] != MODEL_QUIESCE_TIMEOUT || !traffic_in_run[p]) return 0;
      if (env.part_vif.clamp[p] || env.part_vif.quiesce_req[p]) begin
        blh_top_log::error($sformatf(
                           "partition %0d: quiesce timeout with clamp %b quiesce_req %b",
                           p,
                           env.part_vif.clamp[p],
                           env.part_vif.quiesce_req[p]
                           ));
      end
      traffic_timeout_hits[TIMEOUT_QUIESCE]++;
      traffic_timeout_expect[p] = 0;
      traffic_close_records(p, RECORD_OPTIONAL);
      traffic_in_run[p] = 0;
      env.disarm(p);
      env.part_vif.cfg_stop[p] = 1'b0;
    end
    MODEL_RESET_TIMEOUT: begin
      if (traffic_timeout_expect[p] != MODEL_RESET_TIMEOUT || !traffic_in_run[p]) return 0;

      // Every interval was compared, so the run's records reach the log
      report.alt_interval = traffic_run[p].model.lowest_fail();
      env.scoreboard.check_complete(p);
      traffic_close_records(p, RECORD_REQUIRED);
      traffic_timeout_hits[TIMEOUT_RESET]++;
      traffic_timeout_expect[p] = MODEL_RECOVERED;
      traffic_recover_due[p] = 1;
      env.part_vif.cfg_stop[p] = 1'b1;
      env.scoreboard.ending[p] = 1;
    end
    MODEL_RECOVERED: begin
      if (!traffic_recover_due[p]) return 0;

      // The report names the lowest interval that failed before the run ended
      if (traffic_in_run[p] && traffic_run[p] != null) begin
        report.alt_interval = traffic_run[p].model.lowest_fail();
      end
      traffic_recovered[p]++;
      traffic_recover_due[p] = 0;
      if (traffic_timeout_expect[p] == MODEL_RECOVERED) traffic_timeout_expect[p] = 0;
      traffic_close_records(p, RECORD_OPTIONAL);
      exit_watch_stop[p] = 1'b1;
      traffic_in_run[p]  = 0;
      env.disarm(p);
      env.part_vif.cfg_stop[p] = 1'b0;
    end
    default: return 0;
  endcase
  traffic_ended[p]++;
  traffic_faulted[p]++;
  traffic_last_end_aborted[p] = 0;
  traffic_last_end_cycle[p]   = env.cycle();
  traffic_reports[p].push_back(report);
  blh_top_log::info($sformatf(
                    "partition %0d: end %0d taken as a timeout or recovery", p, done.result));
  return 1;
endfunction

// ---------------------------------------------------------------------------
// Timeout cases under traffic
// ---------------------------------------------------------------------------

// Wait for p to leave a timeout case state, or for the limit
task traffic_wait_expect(int unsigned p, int unsigned value, int unsigned limit,
                         output bit reached);
  reached = 0;
  for (int unsigned count = 0; count < limit; count++) begin
    if (traffic_timeout_expect[p] != value) begin
      reached = 1;
      return;
    end
    env.wait_cycles(1);
  end
endtask

// Wait for one more normal run end of p, requesting it again as needed
task traffic_wait_run(int unsigned p, int unsigned limit);
  int unsigned ends = traffic_ended[p] - traffic_faulted[p];
  for (int unsigned count = 0; count < limit; count++) begin
    if (traffic_ended[p] - traffic_faulted[p] > ends) return;
    if (count % 3000 == 0) env.sm.request(p);
    env.wait_cycles(1);
  end
  blh_top_log::error($sformatf("partition %0d ran no run after its timeout case", p));
endtask

// One partition whose quiesce_ack or reset_done never comes, then a normal run
task traffic_timeouts(int unsigned kind);
  int unsigned p;
  int unsigned offset = $urandom;
  bit found = 0;
  bit reached;
  bit periodic;
  blh_tb_part_knobs_t knobs;

  // Pick an idle partition, one that the timer does not request if there is one
  env.wait_cycles((200 + $urandom % 1500) / traffic_pace);
  for (int unsigned waited = 0; waited < 20000 && !found; waited++) begin
    traffic_gate.get(1);
    foreach (traffic_parts[i]) begin
      int unsigned q = traffic_parts[(i+offset)%traffic_parts.size()];
      if (!found && (!traffic_periodic_mask[q] || waited > 2000) && !traffic_lock[q] &&
          !traffic_update_mask[q] &&
          !traffic_in_run[q] && !env.part_vif.quiesce_req[q] && !env.part_vif.quiesce_ack[q] &&
          !env.part_vif.clamp[q] && !traffic_broken(
              q
          )) begin
        p = q;
        found = 1;
        traffic_timeout_part[p] = 1;
      end
    end
    traffic_gate.put(1);
    if (!found) env.wait_cycles(1);
  end
  if (!found) begin
    blh_top_log::error("no idle partition for a timeout case");
    return;
  end
  if (traffic_budget < traffic_cost[p]) traffic_write_budget(traffic_cost[p]);

  // A timer request behind the case would start a second run into the same timeout
  periodic = traffic_periodic_mask[p];
  if (periodic) begin
    traffic_periodic_mask[p] = 1'b0;
    env.apb.write(blh_top_regs::PERIODIC_MASK, traffic_periodic_mask);
    env.wait_cycles(20);
    if (env.part_vif.quiesce_req[p] || traffic_in_run[p]) traffic_wait_run(p, 60000);
  end

  knobs = env.part_vif.knobs[p];
  if (kind == TIMEOUT_QUIESCE) begin
    // No quiesce_ack: the run is skipped and the partition never leaves mission mode
    blh_top_log::info(
        $sformatf("partition %0d: quiesce_ack withheld, timeout %0d", p, traffic_quiesce_timeout));
    traffic_timeout_expect[p] = MODEL_QUIESCE_TIMEOUT;
    knobs.fence.never_rise = 1'b1;
    env.part_vif.knobs[p] = knobs;
    for (int unsigned attempt = 0; attempt < 4 && traffic_timeout_expect[p] != 0; attempt++) begin
      env.sm.request(p);
      traffic_wait_expect(p, MODEL_QUIESCE_TIMEOUT, traffic_quiesce_timeout + 4000, reached);
    end
    knobs.fence.never_rise = 1'b0;
    env.part_vif.knobs[p]  = knobs;
  end else begin
    // No reset_done: the partition is held faulted until CMD_RECOVER
    blh_top_log::info($sformatf(
                      "partition %0d: reset_done withheld, timeout %0d", p, traffic_reset_timeout));
    traffic_timeout_expect[p] = MODEL_RESET_TIMEOUT;
    knobs.reset.never_rise = 1'b1;
    env.part_vif.knobs[p] = knobs;
    for (
        int unsigned attempt = 0;
        attempt < 4 && traffic_timeout_expect[p] == MODEL_RESET_TIMEOUT;
        attempt++
    ) begin
      env.sm.request(p);
      traffic_wait_expect(p, MODEL_RESET_TIMEOUT, 60000, reached);
    end
    if (traffic_timeout_expect[p] == MODEL_RECOVERED) begin
      bit [31:0] word;
      env.wait_cycles(50);
      if (!env.part_vif.clamp[p] || !env.part_vif.quiesce_req[p] || !env.part_vif.reset_req[p])
      begin
        blh_top_log::error($sformatf(
                           "faulted partition %0d released its outputs: clamp %b quiesce_req %b reset_req %b",
                           p,
                           env.part_vif.clamp[p],
                           env.part_vif.quiesce_req[p],
                           env.part_vif.reset_req[p]
                           ));
      end
      env.apb.read(blh_top_regs::FAULTED, word);
      traffic_apb_reads++;
      if (!word[p]) blh_top_log::error($sformatf("FAULTED %h without partition %0d", word, p));

      // Recover by command, then let the partition's reset controller answer
      env.apb.write(blh_top_regs::CMD_RECOVER, 32'h1 << p);
      knobs.reset.never_rise = 1'b0;
      env.part_vif.knobs[p]  = knobs;
      traffic_wait_expect(p, MODEL_RECOVERED, 40000, reached);
      if (!reached) blh_top_log::error($sformatf("partition %0d: CMD_RECOVER never ended", p));
    end else begin
      knobs.reset.never_rise = 1'b0;
      env.part_vif.knobs[p]  = knobs;
    end
  end
  if (traffic_timeout_expect[p] != 0) begin
    // The case ended otherwise, for example for budget through the hold limit
    traffic_timeout_misses++;
    blh_top_log::info($sformatf("partition %0d: timeout case ended otherwise", p));
    traffic_timeout_expect[p] = 0;
  end

  // The partition runs normally again
  traffic_wait_run(p, 60000);
  if (periodic) begin
    traffic_periodic_mask[p] = 1'b1;
    env.apb.write(blh_top_regs::PERIODIC_MASK, traffic_periodic_mask);
  end
  traffic_gate.get(1);
  traffic_timeout_part[p] = 0;
  traffic_gate.put(1);
endtask

// ---------------------------------------------------------------------------
// Segments and resets
// ---------------------------------------------------------------------------

// Run every driver until each partition has ended enough runs in this segment
task traffic_segment(int unsigned segment);
  longint unsigned begin_cycle = env.cycle();
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    traffic_segment_base[p] = traffic_ended[p] - traffic_faulted[p];
  end
  blh_top_log::info($sformatf("segment %0d", segment));
  traffic_stop = 0;
  fork
    traffic_requests();
    traffic_aborts();
    traffic_budget_writes();
    traffic_rewrites();
    traffic_fault_ready();
    traffic_timeouts(segment % 2);
    begin
      while (!traffic_finished() && env.cycle() - begin_cycle < traffic_cycle_limit / 4) begin
        env.wait_cycles(500);
        traffic_drain_log();
      end
      traffic_stop = 1;
    end
  join
endtask

// Match the reports taken so far against the run ends before a reset. An
// end of the last few hundred cycles may still have its report on the way.
function void traffic_settle_reports();
  blh_top_report_t seen[PARTS][$];
  foreach (env.sm.reports[i]) seen[env.sm.reports[i].partition].push_back(env.sm.reports[i]);
  env.sm.reports.delete();
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    traffic_report_t keep[$];
    foreach (traffic_reports[p][j]) begin
      traffic_report_t item = traffic_reports[p][j];
      if (seen[p].size() > 0 && seen[p][0].code == item.code &&
          (seen[p][0].interval == item.interval || seen[p][0].interval == item.alt_interval)) begin
        void'(seen[p].pop_front());
      end else if (item.required && env.cycle() - item.cycle > 300) begin
        blh_top_log::error($sformatf(
                           "partition %0d: no fault report code %0d interval %0d before the reset",
                           p,
                           item.code,
                           item.interval
                           ));
      end else begin
        keep.push_back(item);
      end
    end
    traffic_reports[p] = keep;
    foreach (seen[p][j]) begin
      blh_top_log::error($sformatf(
                         "partition %0d: fault report code %0d interval %0d matches no end",
                         p,
                         seen[p][j].code,
                         seen[p][j].interval
                         ));
    end
  end
endfunction

// Forget what a reset clears: pending requests, the fail log, reports not taken
function void traffic_forget();
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    traffic_records[p].delete();
    traffic_credits[p].delete();
    foreach (traffic_reports[p][j]) traffic_reports[p][j].required = 0;
    traffic_held_since[p] = 0;
  end
  traffic_update_mask = 0;
endfunction

// Stop checking the runs that a reset ended without a recovery
task traffic_drop_runs();
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (traffic_in_run[p] && !traffic_recover_due[p]) begin
      blh_top_log::info($sformatf("partition %0d: run ended by the reset", p));
      traffic_in_run[p] = 0;
      traffic_close_records(p, RECORD_OPTIONAL);
      env.disarm(p);
      env.part_vif.cfg_stop[p] = 1'b0;
    end
  end
endtask

// Write every setting and table again after a reset that cleared them
task traffic_reprogram();
  env.scoreboard.budget_write('hFFFF);
  traffic_budget = 'hFFFF;
  traffic_budget_cycles.push_back(env.cycle());
  traffic_budget_values.push_back('hFFFF);
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    traffic_program(traffic_versions[p][traffic_shadow[p]]);
  end
  traffic_program_globals();
endtask

// Turn the clock gate's window check of some partitions on or off
function void traffic_window_checks(bit [PARTS-1:0] parts, bit on);
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (parts[p]) begin
      blh_tb_part_knobs_t knobs = env.part_vif.knobs[p];
      knobs.cg_check_off = !on;
      env.part_vif.knobs[p] = knobs;
    end
  end
endfunction

// rst_n or por_n alone in mid-traffic, with an access in the first cycle after it
task traffic_core_reset(bit por);
  bit [31:0] part_mask = 0;
  bit [31:0] value = $urandom & 32'hFF_FFFF;
  bit [31:0] rdata;
  bit [31:0] word;
  bit error;
  bit core_in_reset;
  bit any_clamped;
  bit [PARTS-1:0] recover = '0;
  int unsigned low_cycles = 1 + $urandom % 30;
  int unsigned min_waits;
  int unsigned max_waits;
  int unsigned por_errors = 0;
  string what = por ? "por_n in random traffic" : "rst_n in random traffic";

  // Take every report and record due so far, and request every partition
  env.sm.ready_percent = 100;
  foreach (traffic_parts[i]) env.sm.request(traffic_parts[i]);
  traffic_drain_log();
  env.wait_cycles(20);
  traffic_settle_reports();

  // Prepare the TAP access of the first cycle after the reset
  pins_take();
  if (!por) pin_regacc_request(2'd2, REG_RERUN_LIMIT, value);

  // Wait for a run with a long scan ahead
  for (int unsigned waited = 0; waited < 8000 && !any_clamped; waited++) begin
    if (waited % 2000 == 1999) foreach (traffic_parts[i]) env.sm.request(traffic_parts[i]);
    foreach (traffic_parts[i]) begin
      int unsigned  p = traffic_parts[i];
      blh_run_model model = env.scoreboard.expected[p];
      if (traffic_in_run[p] && env.part_vif.scan_en[p] && model != null &&
          env.scoreboard.shift_index[p] < model.shifts.size() &&
          (model.shifts.size() - env.scoreboard.shift_index[p]) * env.scoreboard.divider[p] > 200)
        any_clamped = 1;
    end
    env.wait_cycles(1);
  end
  if (!any_clamped) blh_top_log::info("no run with a long scan ahead before the reset");

  // Hold off admissions, so that no quiesce handshake is half-way at the freeze
  foreach (traffic_parts[i]) part_mask[traffic_parts[i]] = 1'b1;
  env.apb.write(blh_top_regs::UPDATE_MASK, part_mask);
  env.wait_cycles(20 + $urandom % 60);

  // Wait for a moment with a partition out of service and none at a handshake edge
  for (int unsigned waited = 0; waited < 4000; waited++) begin
    if (por || (traffic_reset_moment(any_clamped) && (any_clamped || waited > 2000))) break;
    env.wait_cycles(1);
  end
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (!por && env.part_vif.clamp[p]) recover[p] = 1'b1;
    if (traffic_in_run[p]) begin
      env.scoreboard.note_abort(p);
      env.scoreboard.ending[p] = 1;
      env.part_vif.cfg_stop[p] = 1'b1;
    end
    traffic_recover_due[p] = recover[p];
  end
  traffic_forget();
  traffic_reports_lossy = 1;
  traffic_reset_recoveries += $countones(recover);
  blh_top_log::info(
      $sformatf(
      "%s, %0d cycles low, clamp %b", por ? "por_n" : "rst_n", low_cycles, env.part_vif.clamp));

  if (!por) begin
    // Warm reset with the freeze checks of the directed tests
    expect_recover = recover;
    expect_faulted = '0;
    expect_scan_state = recover;

    // The freeze forces cg_en of a partition out of service to 0 at once,
    // which can end an open 1:2 or 1:4 window early, so the clock gate's
    // window check rests until the unfreeze. The freeze checks hold cg_en at 0.
    traffic_window_checks(recover, 0);
    warm_assert(1);
    env.wait_cycles(low_cycles);
    warm_release();

    // A short pulse lets the read's first access cycle end before the guard
    // freezes, so it keeps its normal two waits
    first_read_waits(low_cycles, min_waits, max_waits);
    fork
      apb_first_read(blh_top_regs::ID, 32'h424C_0100, what, min_waits, max_waits);
      begin
        pin_update();
        pin_regacc_status(rdata, error, core_in_reset);
        if (core_in_reset) blh_top_log::error("TAP status reports core in reset after the thaw");
      end
    join
    wait (freeze_watch_done);
    traffic_window_checks(recover, 1);
    traffic_reports_lossy = 0;
    env.apb.read_check(REG_RERUN_LIMIT, error ? 32'hFF_FFFF : value, '1,
                       "RERUN_LIMIT after a TAP write on the first tck after rst_n");
  end else begin
    // Power-on reset; keep the partition counters, which por_n clears
    env.check_counters();
    env.part_vif.por_n = 1'b0;
    for (int unsigned i = 1; i <= low_cycles + 1; i++) begin
      bit wrong = 0;
      env.wait_cycles(1);
      wrong = env.sm.vif.done != '0 || env.sm.vif.fault_valid || env.sm.vif.irq ||
          env.ate.vif.out_valid != '0 || env.ate.vif.in_ready != '0 || env.tap.vif.tdo_en;
      for (int unsigned p = 0; p < PARTS; p++) begin
        wrong |= env.part_vif.scan_en[p] || env.part_vif.tp_en[p] != '0 ||
            env.part_vif.cg_en[p] != '1 || env.part_vif.clamp[p] || env.part_vif.reset_req[p] ||
            env.part_vif.quiesce_req[p] || env.part_vif.scan_in[p] != '0;
      end
      if (wrong && ++por_errors <= 4) begin
        blh_top_log::error($sformatf(
                           "cycle %0d of por_n in random traffic: sm_done %b fault_valid %b irq %b scan_en %b clamp %b reset_req %b quiesce_req %b",
                           i,
                           env.sm.vif.done,
                           env.sm.vif.fault_valid,
                           env.sm.vif.irq,
                           env.part_vif.scan_en,
                           env.part_vif.clamp,
                           env.part_vif.reset_req,
                           env.part_vif.quiesce_req
                           ));
      end
    end
    env.part_vif.por_n = 1'b1;
    pin_state = TAP_TLR;
    pin_ir = blh_tap_agent::IR_IDCODE;
    fork
      apb_first_read(blh_top_regs::ID, 32'h424C_0100, what, 2, 30);
      pin_check_idcode("in the first tck cycles after por_n in random traffic");
    join
    traffic_reports_lossy = 0;
  end
  pins_release();
  traffic_drop_runs();

  // The scheduler forgot every request and nothing is faulted
  env.apb.read_check(blh_top_regs::PENDING, 0, '1, {"PENDING after ", what});
  env.apb.read_check(blh_top_regs::FAULTED, 0, '1, {"FAULTED after ", what});
  traffic_reprogram();

  // Every partition out of service recovers, and no other ends
  for (int unsigned waited = 0; waited < 40000; waited++) begin
    bit due = 0;
    foreach (traffic_parts[i]) due |= traffic_recover_due[traffic_parts[i]];
    if (!due) break;
    env.wait_cycles(1);
  end
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (traffic_recover_due[p]) begin
      blh_top_log::error($sformatf("partition %0d did not recover after %s", p, what));
      traffic_recover_due[p] = 0;
    end
    if (recover[p]) exit_watch_stop[p] = 1'b1;
  end
endtask

// trst_n alone in mid-access, with APB and TAP accesses in the first cycle after it
task traffic_tap_reset();
  bit [31:0] old_value;
  bit [31:0] value = $urandom & 32'hFF_FFFF;
  bit [31:0] rdata;
  bit [31:0] word;
  bit error;
  bit core_in_reset;
  int unsigned low_cycles = 5 + $urandom % 20;

  env.apb.read(REG_RERUN_LIMIT, old_value);
  pins_take();
  pin_regacc_request(2'd2, REG_RERUN_LIMIT, value);

  // Update, then trst_n while the access crosses
  pin_tms(1);
  env.wait_cycles($urandom % 4);
  pin_trst(0);
  blh_top_log::info($sformatf("trst_n in mid-access for %0d cycles", low_cycles));
  for (int unsigned i = 0; i < low_cycles; i++) begin
    env.wait_cycles(1);
    if (env.tap.vif.tdo_en) blh_top_log::error("tdo_en high while trst_n is asserted");
  end
  pin_trst(1);
  fork
    apb_first_read(blh_top_regs::ID, 32'h424C_0100, "trst_n in random traffic", 2, 2);
    begin
      pin_check_idcode("in the first tck cycles after trst_n in random traffic");
      pin_regacc(2'd1, REG_RERUN_LIMIT, 0, rdata, error, core_in_reset);
      blh_top_log::check("TAP read after trst_n in random traffic: error", error, 0);
      if (rdata != old_value && rdata != value) begin
        blh_top_log::error(
            $sformatf(
            "RERUN_LIMIT %h after trst_n in mid-write, old %h new %h", rdata, old_value, value));
      end
    end
  join
  env.apb.read(REG_RERUN_LIMIT, word);
  blh_top_log::check("RERUN_LIMIT over APB and TAP after trst_n", word, rdata);
  pins_release();
endtask

// One reset alone while runs are in flight, then back to traffic
task traffic_reset_phase(int unsigned kind);
  blh_top_log::info($sformatf("reset phase %0d", kind));
  traffic_quiet = 1;
  while (traffic_status_busy || traffic_tap_busy || traffic_result_busy != 0) env.wait_cycles(1);
  env.wait_cycles($urandom % 100);
  case (kind)
    TRAFFIC_RESET_WARM: traffic_core_reset(0);
    TRAFFIC_RESET_POR: traffic_core_reset(1);
    default: traffic_tap_reset();
  endcase
  traffic_resets_done[kind]++;
  traffic_quiet = 0;
endtask

// Print the phase counts and fail if a phase never ran
function void traffic_phase_summary();
  int unsigned recovered = 0;
  foreach (traffic_parts[i]) recovered += traffic_recovered[traffic_parts[i]];
  $display(
      "  resets: rst_n %0d (%0d partitions out of service), por_n %0d, trst_n %0d; timeouts: quiesce %0d, reset %0d, ended otherwise %0d; recoveries %0d",
      traffic_resets_done[TRAFFIC_RESET_WARM], traffic_reset_recoveries,
      traffic_resets_done[TRAFFIC_RESET_POR], traffic_resets_done[TRAFFIC_RESET_TAP],
      traffic_timeout_hits[TIMEOUT_QUIESCE], traffic_timeout_hits[TIMEOUT_RESET],
      traffic_timeout_misses, recovered);
  foreach (traffic_resets_done[kind]) begin
    if (traffic_resets_done[kind] != 1)
      blh_top_log::error($sformatf("reset phase %0d ran %0d times", kind, traffic_resets_done[kind]
                         ));
  end
  if (traffic_timeout_hits[TIMEOUT_QUIESCE] == 0) blh_top_log::error("no quiesce timeout case hit");
  if (traffic_timeout_hits[TIMEOUT_RESET] == 0)
    blh_top_log::error("no reset-done timeout case hit");
endfunction
