// Constrained-random regression, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_random(output bit handled);
  handled = 1;
  case (name)
    "invariants_random": invariants_random();
    "random_traffic": random_traffic();
    default: begin
      // Take any seed suffix, because the make rule turns random_traffic_s<N> into seed N
      if (name.len() > 16 && name.substr(0, 15) == "random_traffic_s") random_traffic();
      else handled = 0;
    end
  endcase
endtask

// ---------------------------------------------------------------------------
// Random traffic on every partition
// ---------------------------------------------------------------------------

// Abort targets, named by what the partition ports show
typedef enum int unsigned {
  TARGET_PENDING,
  TARGET_SAME_CYCLE,
  TARGET_QUIESCE,
  TARGET_SHIFT,
  TARGET_CAPTURE,
  TARGET_EXIT_RESET,
  TARGET_RELEASE,
  TARGET_ANY
} traffic_target_e;

// Expected fail-log record of a run, open until the run ends
typedef struct {
  int unsigned run_id;
  int unsigned state;
  blh_model_record_t record;
} traffic_record_t;

// Expected fault report of a run end
typedef struct {
  int unsigned code;
  int unsigned interval;
  int unsigned alt_interval;
  bit required;
  longint unsigned cycle;
} traffic_report_t;

localparam int unsigned RECORD_OPEN = 0;
localparam int unsigned RECORD_REQUIRED = 1;
localparam int unsigned RECORD_OPTIONAL = 2;

int unsigned traffic_parts[$];
bit traffic_member[PARTS];
blh_top_rand_cfg traffic_cfg[PARTS];
blh_top_run traffic_versions[PARTS][$];
int unsigned traffic_shadow[PARTS];
blh_top_run traffic_run[PARTS];
int unsigned traffic_run_version[PARTS];
blh_top_run traffic_last_run[PARTS];
int unsigned traffic_last_run_version[PARTS];
bit traffic_last_end_aborted[PARTS];
longint unsigned traffic_last_end_cycle[PARTS];
int unsigned traffic_run_id[PARTS];
bit traffic_in_run[PARTS];
bit traffic_lock[PARTS];
bit traffic_stop;
bit traffic_tracking;
semaphore traffic_gate = new(1);

// Event history for the outcomes that depend on timing
longint unsigned traffic_done_cycles[PARTS][$];
longint unsigned traffic_abort_cycles[PARTS][$];
longint unsigned traffic_budget_cycles[$];
int unsigned traffic_budget_values[$];
longint unsigned traffic_decrease_cycles[$];
longint unsigned traffic_held_since[PARTS];
traffic_record_t traffic_records[PARTS][$];
// Records taken for runs that ended early, which a later run of the same
// version may have sent instead
blh_model_record_t traffic_credits[PARTS][$];
traffic_report_t traffic_reports[PARTS][$];

// Settings shared by the drivers
int unsigned traffic_cost[PARTS];
int unsigned traffic_prio[PARTS];
int unsigned traffic_sum_cost;
int unsigned traffic_max_cost;
int unsigned traffic_budget;
longint unsigned traffic_hold_limit;
bit [31:0] traffic_update_mask;
bit [31:0] traffic_periodic_mask;
int unsigned traffic_target_runs = 3;
// Events come this many times faster in the large build, which runs fewer cycles
int unsigned traffic_pace = 1;
int unsigned traffic_large_patterns = 8;
int unsigned traffic_large_length = 6;
longint unsigned traffic_cycle_limit;

// Counts per partition
int unsigned traffic_passed[PARTS];
int unsigned traffic_failed[PARTS];
int unsigned traffic_aborted[PARTS];
int unsigned traffic_budget_ended[PARTS];
int unsigned traffic_faulted[PARTS];
int unsigned traffic_cancelled[PARTS];
int unsigned traffic_ended[PARTS];
int unsigned traffic_rewrite_count[PARTS];
int unsigned traffic_new_version_runs[PARTS];
longint unsigned traffic_peak[PARTS];
longint unsigned traffic_peak_allowed[PARTS];
int unsigned traffic_abort_hits[8];
int unsigned traffic_boundary_holds;
int unsigned traffic_boundary_attempts;
int unsigned traffic_tap_count;
int unsigned traffic_apb_reads;
int unsigned traffic_log_records;
int unsigned traffic_worst_abort;

function bit traffic_recent(ref longint unsigned cycles[$], input longint unsigned since);
  foreach (cycles[i]) if (cycles[i] >= since) return 1;
  return 0;
endfunction

// Earliest cycle whose events can still explain a run end of p. A partition
// holds at most one run and one pending request, so the entry that ends now
// existed after the end before the previous one.
function longint unsigned traffic_window_start(int unsigned p);
  int unsigned count = traffic_done_cycles[p].size();
  if (count < 2 || traffic_done_cycles[p][count-2] < 64) return 0;

  // Allow for the cycles between a register write and the scheduler acting on it
  return traffic_done_cycles[p][count-2] - 64;
endfunction

function bit traffic_finished();
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (traffic_ended[p] - traffic_faulted[p] < traffic_segment_base[p] + traffic_target_runs)
      return 0;
  end
  return 1;
endfunction

// Return 1 if the partition's current version cannot start a run
function bit traffic_broken(int unsigned p);
  blh_top_run run = traffic_versions[p][traffic_shadow[p]];
  int unsigned outcome = run.model.outcome(run.expected_crc);
  return outcome != MODEL_PASS && outcome != MODEL_FAIL;
endfunction

// Draw the settings of one partition's next version
function blh_top_run traffic_new_version(int unsigned p, bit keep_config, bit allow_errors);
  blh_top_rand_cfg cfg = new();
  blh_top_run run;
  if (PARTS > 4) begin
    cfg.max_run_patterns = traffic_large_patterns;
    cfg.max_length = traffic_large_length;
  end
  if (!cfg.randomize()) $fatal(1, "partition %0d: randomize failed", p);
  if (!allow_errors) begin
    cfg.crc_error = 0;
    cfg.config_error = 0;
  end
  if (keep_config && traffic_cfg[p] != null) begin
    // Keep the window registers and draw a new table only
    cfg.divider = traffic_cfg[p].divider;
    cfg.dead_pre = traffic_cfg[p].dead_pre;
    cfg.dead_post = traffic_cfg[p].dead_post;
    cfg.chain_length = traffic_cfg[p].chain_length;
    cfg.se_depth = traffic_cfg[p].se_depth;
    cfg.ratio_code = traffic_cfg[p].ratio_code;
    cfg.pulses = traffic_cfg[p].pulses;
    cfg.stagger = traffic_cfg[p].stagger;
    cfg.chain_mask = traffic_cfg[p].chain_mask;
    cfg.weight = traffic_cfg[p].weight;
    cfg.config_error = 0;
  end
  if (traffic_cfg[p] != null) begin
    cfg.cost = traffic_cfg[p].cost;
    cfg.priority_level = traffic_cfg[p].priority_level;
    cfg.source = traffic_cfg[p].source;
  end
  traffic_cfg[p] = cfg;
  run = cfg.make_run(p);
  blh_top_log::info($sformatf(
                    "partition %0d version %0d: %s, outcome %0d",
                    p,
                    traffic_versions[p].size(),
                    cfg.describe(),
                    run.model.outcome(run.expected_crc)
                    ));
  return run;
endfunction

// Write every register and table entry of a version
task traffic_program(blh_top_run run);
  env.program_config(run);
  env.program_table(run);
endtask

// Follow one partition's runs and check every end against the model
task traffic_track(int unsigned p);
  bit quiesce_q = 0;
  blh_top_done_t done;
  while (traffic_tracking) begin
    env.wait_cycles(1);

    // Arm the checkers with the version in the shadow bank at admission
    if (env.part_vif.quiesce_req[p] && !quiesce_q) begin
      blh_top_run run = traffic_versions[p][traffic_shadow[p]];
      int unsigned outcome = run.model.outcome(run.expected_crc);
      traffic_in_run[p] = 1;
      traffic_run[p] = run;
      traffic_run_version[p] = traffic_shadow[p];
      traffic_run_id[p]++;
      if (outcome != MODEL_PASS && outcome != MODEL_FAIL) begin
        blh_top_log::error($sformatf(
                           "partition %0d: quiesce_req rose for version %0d, which must end with %0d untouched",
                           p,
                           traffic_shadow[p],
                           outcome
                           ));
      end
      env.arm(run, 0);
      foreach (run.model.records[i]) begin
        traffic_record_t item;
        item.run_id = traffic_run_id[p];
        item.state = RECORD_OPEN;
        item.record = run.model.records[i];
        traffic_records[p].push_back(item);
      end
    end
    quiesce_q = env.part_vif.quiesce_req[p];
    if (env.sm.take_done(p, done)) traffic_end(p, done);
  end
endtask

// Classify one sm_done of p
task traffic_end(int unsigned p, blh_top_done_t done);
  blh_top_run version = traffic_versions[p][traffic_shadow[p]];
  longint unsigned since = traffic_window_start(p);
  longint unsigned now = env.cycle();
  bit abort_excuse = traffic_recent(traffic_abort_cycles[p], since);
  bit budget_excuse = 0;
  bit run_end;
  int unsigned expected;
  traffic_report_t report;

  // A budget below the cost at any time since then, or a hold that may have
  // lasted the hold limit, explains a BUDGET end
  foreach (traffic_budget_cycles[i]) begin
    bit in_effect = traffic_budget_cycles[i] >= since ||
        i + 1 == traffic_budget_cycles.size() || traffic_budget_cycles[i+1] > since;
    if (in_effect && traffic_budget_values[i] < traffic_cost[p]) budget_excuse = 1;
  end
  if (now - since >= traffic_hold_limit) begin
    foreach (traffic_decrease_cycles[i]) begin
      if (now - traffic_decrease_cycles[i] >= traffic_hold_limit) budget_excuse = 1;
    end
  end
  traffic_done_cycles[p].push_back(now);

  // A run reports done after quiesce_ack has fallen, so an end before that
  // belongs to a request behind the run
  run_end = traffic_in_run[p] && !env.part_vif.quiesce_req[p] && !env.part_vif.quiesce_ack[p];

  // A cancel can still come out just before the run's own done; take the
  // earlier ABORTED end as that cancel when a completed run follows it
  if (!run_end && (done.result == MODEL_PASS || done.result == MODEL_FAIL) &&
      traffic_last_end_aborted[p] && now - traffic_last_end_cycle[p] < 64) begin
    blh_top_log::info($sformatf(
                      "partition %0d: the ABORTED end %0d cycles ago was a cancel", p,
                      now - traffic_last_end_cycle[p]));
    traffic_aborted[p]--;
    traffic_ended[p]--;
    traffic_cancelled[p]++;
    traffic_in_run[p] = 1;
    traffic_run[p] = traffic_last_run[p];
    traffic_run_version[p] = traffic_last_run_version[p];
    foreach (traffic_records[p][i]) begin
      if (traffic_records[p][i].run_id == traffic_run_id[p]) traffic_records[p][i].state = RECORD_OPEN;
    end
    run_end = 1;
  end
  traffic_last_end_aborted[p] = run_end && done.result == MODEL_ABORTED;
  traffic_last_end_cycle[p] = now;
  if (run_end) begin
    traffic_last_run[p] = traffic_run[p];
    traffic_last_run_version[p] = traffic_run_version[p];
  end
  if (run_end) version = traffic_run[p];
  expected = version.model.outcome(version.expected_crc);
  if (traffic_phase_end(p, done, run_end, version)) return;
  report.code = done.result;
  report.interval = 0;
  report.required = 1;
  report.cycle = now;

  // A run ended early reports the lowest interval that had failed by then
  report.alt_interval = run_end ? version.model.lowest_fail() : 0;

  case (done.result)
    MODEL_ABORTED, MODEL_BUDGET: begin
      bit excuse = (done.result == MODEL_ABORTED) ? abort_excuse : budget_excuse;
      if (!excuse) begin
        blh_top_log::error($sformatf(
                           "partition %0d: sm_result %0d with no %s since cycle %0d",
                           p,
                           done.result,
                           (done.result == MODEL_ABORTED) ? "abort" : "budget decrease below its cost or hold past the limit",
                           since
                           ));
      end
      if (run_end) begin
        traffic_ended[p]++;
        if (done.result == MODEL_ABORTED) traffic_aborted[p]++;
        else traffic_budget_ended[p]++;
      end else begin
        traffic_cancelled[p]++;
      end

      // A request ended before admission gives no report
      report.required = 0;
    end
    MODEL_PASS, MODEL_FAIL: begin
      if (!run_end || done.result != expected) begin
        blh_top_log::error($sformatf(
                           "partition %0d: sm_result %0d, model %0d for version %0d%s",
                           p,
                           done.result,
                           expected,
                           traffic_shadow[p],
                           run_end ? "" : " (the partition was never quiesced)"
                           ));
      end
      if (run_end) begin
        traffic_ended[p]++;
        if (done.result == MODEL_PASS) traffic_passed[p]++;
        else traffic_failed[p]++;
        if (version != traffic_versions[p][0]) traffic_new_version_runs[p]++;
        env.scoreboard.check_complete(p);
        fork
          traffic_check_result(p, version, done.result);
        join_none
      end
      report.interval = version.model.lowest_fail();
    end
    default: begin
      if (run_end || done.result != expected) begin
        blh_top_log::error($sformatf(
                           "partition %0d: sm_result %0d, model %0d for version %0d%s",
                           p,
                           done.result,
                           expected,
                           traffic_shadow[p],
                           run_end ? " after quiesce_req rose" : ""
                           ));
      end
      traffic_ended[p]++;
      traffic_faulted[p]++;
    end
  endcase
  if (traffic_reports_lossy) report.required = 0;
  if (done.result != MODEL_PASS) traffic_reports[p].push_back(report);
  blh_top_log::info($sformatf(
                    "partition %0d: end %0d taken as %s of version %0d, model %0d",
                    p,
                    done.result,
                    run_end ? string'("a run end") : string'("an end before the partition was touched"),
                    (run_end && version != null) ? traffic_run_version[p] : traffic_shadow[p],
                    expected
                    ));

  // Close the run's fail-log records
  foreach (traffic_records[p][i]) begin
    if (traffic_records[p][i].state == RECORD_OPEN && run_end) begin
      traffic_records[p][i].state =
          (done.result == MODEL_FAIL || done.result == MODEL_PASS) ? RECORD_REQUIRED : RECORD_OPTIONAL;
      blh_top_log::info($sformatf(
                        "partition %0d: run %0d expects a fail log record of interval %0d%s",
                        p,
                        traffic_records[p][i].run_id,
                        traffic_records[p][i].record.interval,
                        (traffic_records[p][i].state == RECORD_REQUIRED) ? "" : " or none"));
    end
  end
  if (run_end) begin
    env.disarm(p);
    env.part_vif.cfg_stop[p] = 1'b0;
    traffic_in_run[p] = 0;
  end
endtask

// Read RESULT after a completed run, unless another end has come since
task traffic_check_result(int unsigned p, blh_top_run version, int unsigned result);
  bit [31:0] word;
  int unsigned ends = traffic_done_cycles[p].size();
  if (traffic_quiet) return;
  traffic_result_busy++;
  env.apb.read(blh_top_regs::window(p, blh_top_regs::RESULT), word);
  traffic_result_busy--;
  traffic_apb_reads++;
  if (traffic_done_cycles[p].size() != ends) return;
  foreach (env.sm.dones[i]) if (env.sm.dones[i].partition == p) return;
  blh_top_log::check($sformatf("partition %0d RESULT.result", p), word[3:0], result);
  blh_top_log::check($sformatf("partition %0d RESULT.bitmap", p), word[31:16],
                     version.model.fail_bitmap);
endtask

// Issue requests from every source, merged and repeated
task traffic_requests();
  while (!traffic_stop) begin
    int unsigned p;
    blh_top_source_e source;
    env.wait_cycles(10 + $urandom % (1600 / traffic_parts.size()));
    p = traffic_parts[$urandom%traffic_parts.size()];
    source = ($urandom % 3 == 0) ? blh_top_source_e'($urandom % 4) : traffic_cfg[p].source;
    traffic_gate.get(1);
    if (!traffic_lock[p] && !traffic_timeout_part[p]) begin
      case (source)
        SOURCE_SM: begin
          env.sm.request(p);

          // Repeat at once from software so both requests merge
          if ($urandom % 4 == 0) env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
        end
        SOURCE_SOFTWARE: env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
        SOURCE_KEYON: begin
          bit [31:0] mask = 0;
          foreach (traffic_parts[i]) begin
            int unsigned q = traffic_parts[i];
            if (!traffic_lock[q] && !traffic_timeout_part[q] && (q == p || $urandom % 4 == 0)) begin
              mask[q] = 1'b1;
            end
          end
          env.apb.write(blh_top_regs::KEYON_MASK, mask);
          env.apb.write(blh_top_regs::CMD_KEYON, 32'h1);
        end
        default: begin
          // Timer partitions are requested by the timer alone; pulse the
          // safety manager for the others
          if (!traffic_periodic_mask[p]) env.sm.request(p);
        end
      endcase
    end
    traffic_gate.put(1);
  end
endtask

// Return 1 when p shows the ports of an abort target
function bit traffic_at_target(int unsigned p, traffic_target_e target);
  case (target)
    TARGET_QUIESCE: return env.part_vif.quiesce_req[p] && !env.part_vif.clamp[p];
    TARGET_SHIFT: return env.part_vif.scan_en[p] && env.part_vif.clamp[p];
    TARGET_CAPTURE: begin
      return env.part_vif.clamp[p] && !env.part_vif.scan_en[p] && !env.part_vif.reset_req[p] &&
          env.part_vif.capture_edge[p];
    end
    TARGET_EXIT_RESET: return env.part_vif.reset_req[p] && !env.part_vif.reset_done[p];
    TARGET_RELEASE: return env.part_vif.clamp[p] && !env.part_vif.reset_req[p] &&
          env.part_vif.reset_done[p];
    default: return 1;
  endcase
endfunction

// Abort random partitions in every sequencer state
task traffic_aborts();
  while (!traffic_stop) begin
    int unsigned p;
    int unsigned waited = 0;
    traffic_target_e target;
    bit software = $urandom % 2;
    bit bounded;
    longint unsigned start;
    traffic_pause((100 + $urandom % 800) / traffic_pace);
    if (traffic_stop) break;
    p = traffic_parts[$urandom%traffic_parts.size()];
    target = traffic_target_e'($urandom % 8);

    // Pend a request and abort it at once, or in the same cycle
    if (target == TARGET_PENDING || target == TARGET_SAME_CYCLE) begin
      traffic_gate.get(1);
      if (!traffic_lock[p] && !traffic_timeout_part[p]) begin
        traffic_abort_cycles[p].push_back(env.cycle());
        @(negedge env.sm.vif.clk);
        env.sm.vif.test_req[p] = 1'b1;
        if (target == TARGET_SAME_CYCLE) env.sm.vif.abort[p] = 1'b1;
        @(negedge env.sm.vif.clk);
        env.sm.vif.test_req[p] = 1'b0;
        env.sm.vif.abort[p] = 1'b1;
        @(negedge env.sm.vif.clk);
        env.sm.vif.abort[p] = 1'b0;
        env.part_vif.cfg_stop[p] = 1'b1;
        env.scoreboard.note_abort(p);
        env.scoreboard.ending[p] = 1;
        traffic_abort_hits[int'(target)]++;
      end
      traffic_gate.put(1);
      continue;
    end

    // Wait for a partition in the target state, then abort it in the next cycle
    while (waited < 6000 && !traffic_stop) begin
      bit seen = 0;
      foreach (traffic_parts[i]) begin
        if (traffic_at_target(traffic_parts[i], target) && !traffic_timeout_part[traffic_parts[i]] &&
            !seen && $urandom % 2) begin
          p = traffic_parts[i];
          seen = 1;
        end
      end
      if (seen) break;
      env.wait_cycles(1);
      waited++;
    end
    if (!traffic_at_target(p, target) || traffic_timeout_part[p]) continue;
    bounded = (target == TARGET_SHIFT || target == TARGET_CAPTURE) && env.part_vif.clamp[p] &&
        !env.part_vif.reset_req[p] && !env.part_vif.reset_done[p];
    traffic_abort_hits[int'(target)]++;
    env.part_vif.cfg_stop[p] = 1'b1;
    env.scoreboard.ending[p] = 1;
    traffic_abort_cycles[p].push_back(env.cycle());
    if (software) begin
      env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
      start = env.cycle();
      env.scoreboard.note_abort(p);
    end else begin
      @(negedge env.sm.vif.clk);
      env.sm.vif.abort[p] = 1'b1;
      env.scoreboard.note_abort(p);
      start = env.cycle();
      @(negedge env.sm.vif.clk);
      env.sm.vif.abort[p] = 1'b0;
    end

    // Measure the abort bound from scan and capture states. A CMD_ABORT can
    // wait for the APB port while a short run ends, so check the state again
    // where the bound starts. The release after the reset handshake shows
    // clamp high with reset_req and reset_done low, as a capture window does,
    // so a run that has already raised reset_req is left out.
    bounded = bounded && env.part_vif.clamp[p] && !env.part_vif.reset_req[p] &&
        !env.part_vif.reset_done[p] && !traffic_reset_seen[p];
    if (!bounded) continue;
    while (!(env.part_vif.reset_req[p] && env.part_vif.clamp[p] && !env.part_vif.scan_en[p] &&
             env.part_vif.tp_en[p] == '0) && env.cycle() - start < 200) begin
      env.wait_cycles(1);
    end
    if (env.cycle() - start > traffic_worst_abort) traffic_worst_abort = env.cycle() - start;
    if (env.cycle() - start > 64) begin
      blh_top_log::error($sformatf(
                         "partition %0d: clamp and reset_req %0d cycles after the %s abort in state %s",
                         p,
                         env.cycle() - start,
                         software ? "CMD_ABORT" : "sm_abort",
                         target.name()
                         ));
    end
  end
endtask

// A budget between the largest cost and half the sum, so that runs compete
function int unsigned traffic_random_budget();
  int unsigned high = (traffic_sum_cost / 2 > traffic_max_cost) ? traffic_sum_cost / 2 : traffic_max_cost;
  return traffic_max_cost + $urandom % (high - traffic_max_cost + 1);
endfunction

// Note a BUDGET write for the checks that depend on it
task traffic_write_budget(int unsigned value);
  // Keep a partition under a timeout case from ending for budget instead
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (traffic_timeout_part[p] && traffic_cost[p] > value) value = traffic_cost[p];
  end
  env.apb.write(blh_top_regs::BUDGET, value);
  env.scoreboard.budget_write(value);
  if (value < traffic_budget) traffic_decrease_cycles.push_back(env.cycle());
  traffic_budget = value;
  traffic_budget_cycles.push_back(env.cycle());
  traffic_budget_values.push_back(value);

  // A run above the budget leaves through the abort exit, so stop its timing check
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    if (traffic_cost[p] > value && env.part_vif.quiesce_req[p]) begin
      env.part_vif.cfg_stop[p] = 1'b1;
      env.scoreboard.ending[p] = 1;
    end
  end
endtask

// Move the budget up and down, below running costs and onto reseed boundaries
task traffic_budget_writes();
  while (!traffic_stop) begin
    int unsigned kind = $urandom % 5;
    traffic_pause((300 + $urandom % 2500) / traffic_pace);
    if (traffic_stop) break;
    case (kind)
      0: traffic_write_budget(traffic_random_budget());
      1: traffic_write_budget(traffic_max_cost + $urandom % (traffic_max_cost + 1));

      // Below a running partition's own cost, then back up
      2: begin
        foreach (traffic_parts[i]) begin
          int unsigned p = traffic_parts[i];
          if (env.part_vif.scan_en[p] && traffic_cost[p] > 1 && !traffic_timeout_part[p]) begin
            traffic_write_budget(traffic_cost[p] - 1 - $urandom % 2);
            blh_top_log::info($sformatf(
                              "partition %0d: budget %0d below its cost %0d mid-run",
                              p,
                              traffic_budget,
                              traffic_cost[p]
                              ));
            env.wait_cycles(200 + $urandom % 1500);
            traffic_write_budget(traffic_random_budget());
            break;
          end
        end
      end

      // A decrease timed to land in the capture window of a reseed boundary
      3: traffic_boundary_hold();
      default: traffic_write_budget(traffic_sum_cost);
    endcase
  end
endtask

task traffic_boundary_hold();
  int unsigned p;
  int unsigned target_shift = 0;
  int unsigned waited = 0;
  int unsigned shifts_seen;
  bit found = 0;
  bit [31:0] held;
  blh_top_run run;

  // Find a running partition with an interval boundary still ahead
  foreach (traffic_parts[i]) begin
    p = traffic_parts[i];
    run = traffic_run[p];
    if (!traffic_in_run[p] || run == null || run.cfg.intervals < 2 || traffic_timeout_part[p]) continue;
    if (!env.part_vif.clamp[p] || env.part_vif.reset_req[p]) continue;
    shifts_seen = env.scoreboard.shift_index[p];
    foreach (run.model.shifts[j]) begin
      blh_model_shift_t item = run.model.shifts[j];
      if (j <= shifts_seen || item.pass != PASS_NORMAL) continue;
      if (item.pattern == run.entries[item.interval].patterns - 1 &&
          item.shift == run.cfg.chain_length - 1 && item.interval + 1 < run.cfg.intervals) begin
        target_shift = j;
        found = 1;
        break;
      end
    end
    if (found) break;
  end
  if (!found) return;

  // Drop p to the lowest priority, so that the hold falls on it, then write
  // the budget down to its own cost after the boundary's last load shift
  traffic_boundary_attempts++;
  env.apb.write(blh_top_regs::part_cost(p), traffic_cost[p]);
  while (env.scoreboard.shift_index[p] <= target_shift && waited < 20000 && traffic_in_run[p]) begin
    env.wait_cycles(1);
    waited++;
  end
  if (!traffic_in_run[p] || env.scoreboard.shift_index[p] <= target_shift) begin
    env.apb.write(blh_top_regs::part_cost(p), (traffic_prio[p] << 8) | traffic_cost[p]);
    return;
  end
  traffic_write_budget(traffic_cost[p]);
  env.apb.read(blh_top_regs::HELD, held);
  traffic_apb_reads++;
  if (held[p]) traffic_boundary_holds++;
  blh_top_log::info($sformatf(
                    "partition %0d: budget %0d at the boundary after shift %0d, HELD %h",
                    p,
                    traffic_cost[p],
                    target_shift,
                    held
                    ));
  env.wait_cycles(100 + $urandom % 1500);
  traffic_write_budget(traffic_sum_cost);
  env.apb.write(blh_top_regs::part_cost(p), (traffic_prio[p] << 8) | traffic_cost[p]);
endtask

// Rewrite tables and configurations of running and pending partitions
task traffic_rewrites();
  while (!traffic_stop) begin
    int unsigned p;
    bit use_mask;
    bit [31:0] status;
    blh_top_run run;
    traffic_pause((500 + $urandom % 3000) / traffic_pace);
    if (traffic_stop) break;
    p = traffic_parts[$urandom%traffic_parts.size()];

    // Repair a partition whose table or configuration is broken first
    foreach (traffic_parts[i]) if (traffic_broken(traffic_parts[i]) && $urandom % 2) p = traffic_parts[i];
    if (traffic_timeout_part[p]) continue;

    // Timer requests come without warning, so only the update mask guards them
    use_mask = ($urandom % 2) || traffic_periodic_mask[p];
    run = traffic_new_version(p, $urandom % 2, !traffic_broken(p));
    if (use_mask) begin
      traffic_update_mask[p] = 1'b1;
      env.apb.write(blh_top_regs::UPDATE_MASK, traffic_update_mask);
    end else begin
      traffic_gate.get(1);
      traffic_lock[p] = 1;
      traffic_gate.put(1);
    end
    env.wait_cycles(32);

    // Without the mask, a pending request could be admitted mid-write
    env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), status);
    traffic_apb_reads++;
    if (!use_mask && status[0]) begin
      traffic_lock[p] = 0;
      continue;
    end
    blh_top_log::info($sformatf(
                      "partition %0d: rewrite to version %0d %s, STATUS %h",
                      p,
                      traffic_versions[p].size(),
                      use_mask ? "under UPDATE_MASK" : "without UPDATE_MASK",
                      status
                      ));
    traffic_program(run);

    // The run in progress keeps its snapshot; switch once it has ended
    for (int unsigned polls = 0; polls < 2000; polls++) begin
      env.apb.read(blh_top_regs::window(p, blh_top_regs::STATUS), status);
      traffic_apb_reads++;
      if (!status[1]) break;
      env.wait_cycles(50);
    end
    if (status[1]) blh_top_log::error($sformatf("partition %0d: run did not end", p));
    env.wait_cycles(32);
    traffic_versions[p].push_back(run);
    traffic_shadow[p] = traffic_versions[p].size() - 1;
    traffic_rewrite_count[p]++;
    if (use_mask) begin
      traffic_update_mask[p] = 1'b0;
      env.apb.write(blh_top_regs::UPDATE_MASK, traffic_update_mask);
    end else begin
      traffic_lock[p] = 0;
    end
  end
endtask

// Wait up to a number of cycles, less once the drivers are told to stop
task traffic_pause(int unsigned cycles);
  for (int unsigned count = 0; count < cycles && !traffic_stop; count++) env.wait_cycles(1);
endtask

// Hold sm_fault_ready low for random stretches
task traffic_fault_ready();
  while (!traffic_stop) begin
    env.sm.ready_percent = 0;
    traffic_pause($urandom % 3000);
    env.sm.ready_percent = 30 + $urandom % 71;
    traffic_pause(500 + $urandom % 3000);
  end
  env.sm.ready_percent = 100;
endtask

// Read status over APB and TAP, and follow held runs towards the hold limit
task traffic_status_reads();
  while (traffic_tracking) begin
    bit [31:0] counted;
    bit [31:0] held;
    env.wait_cycles(30 + $urandom % 60);
    if (traffic_quiet) continue;
    traffic_status_busy = 1;
    env.apb.read(blh_top_regs::COUNTED, counted);
    env.apb.read(blh_top_regs::HELD, held);
    traffic_status_busy = 0;
    traffic_apb_reads += 2;
    if (counted[15:0] > counted[31:16]) begin
      blh_top_log::error($sformatf(
                         "COUNTED %0d above the enforced budget %0d", counted[15:0], counted[31:16]));
    end
    foreach (traffic_parts[i]) begin
      int unsigned p = traffic_parts[i];
      if (!held[p]) begin
        traffic_held_since[p] = 0;
      end else if (traffic_held_since[p] == 0) begin
        traffic_held_since[p] = env.cycle();
      end else if (env.cycle() - traffic_held_since[p] + 600 > traffic_hold_limit) begin
        // The hold limit will end the run through the abort exit
        env.part_vif.cfg_stop[p] = 1'b1;
        env.scoreboard.ending[p] = 1;
      end
    end
  end
endtask

task traffic_tap_reads();
  env.tap.reset();
  while (traffic_tracking) begin
    bit [31:0] word;
    env.wait_cycles(200 + $urandom % 800);
    if (!traffic_tracking) break;
    if (traffic_quiet) continue;
    traffic_tap_busy = 1;
    env.tap.read(blh_top_regs::COUNTED, word);
    traffic_tap_count++;
    if (word[15:0] > word[31:16]) begin
      blh_top_log::error($sformatf(
                         "COUNTED over TAP %0d above the enforced budget %0d", word[15:0], word[31:16]));
    end
    if (!traffic_quiet) begin
      env.tap.read(blh_top_regs::ID, word);
      traffic_tap_count++;
      blh_top_log::check("ID over TAP", word, 32'h424C_0100);
    end
    traffic_tap_busy = 0;
  end
  env.tap.stop();
endtask

// Drain the fail log and match every record against the runs' models
task traffic_drain_log();
  bit [31:0] info;
  bit [31:0] word[4];
  forever begin
    env.apb.read(blh_top_regs::FAILLOG_INFO, info);
    traffic_apb_reads++;
    if (!info[31]) break;
    env.apb.read(blh_top_regs::FAILLOG_EXP_LO, word[0]);
    env.apb.read(blh_top_regs::FAILLOG_EXP_HI, word[1]);
    env.apb.read(blh_top_regs::FAILLOG_ACT_LO, word[2]);
    env.apb.read(blh_top_regs::FAILLOG_ACT_HI, word[3]);
    env.apb.write(blh_top_regs::FAILLOG_POP, 1);
    traffic_match_record(info, {word[1], word[0]}, {word[3], word[2]});
  end
endtask

// Take a record that arrived for an ended run of the same content, if any
function bit traffic_take_credit(int unsigned p, blh_model_record_t record);
  for (int c = 0; c < traffic_credits[p].size(); c++) begin
    blh_model_record_t credit = traffic_credits[p][c];
    if (credit.interval == record.interval && credit.expected == record.expected &&
        credit.actual == record.actual) begin
      traffic_credits[p].delete(c);
      return 1;
    end
  end
  return 0;
endfunction

function void traffic_match_record(bit [31:0] info, bit [63:0] expected, bit [63:0] actual);
  int unsigned p = info[27:24];
  int match = -1;
  traffic_log_records++;
  if (p >= PARTS) begin
    blh_top_log::error($sformatf("fail log record for partition %0d", p));
    return;
  end
  foreach (traffic_records[p][i]) begin
    blh_model_record_t record = traffic_records[p][i].record;
    if (info[30] == record.kind && info[19:16] == record.interval && expected == record.expected &&
        ((actual ^ record.actual) & ~record.actual_unknown) == 0) begin
      match = i;
      break;
    end
  end
  if (match < 0) begin
    blh_top_log::error($sformatf(
                       "partition %0d: fail log record interval %0d expected %h actual %h matches no run",
                       p,
                       info[19:16],
                       expected,
                       actual
                       ));
    return;
  end

  blh_top_log::info($sformatf(
                    "partition %0d: fail log record of interval %0d from run %0d, %0d records expected",
                    p,
                    info[19:16],
                    traffic_records[p][match].run_id,
                    traffic_records[p].size()
                    ));
  if (traffic_records[p][match].state == RECORD_OPTIONAL) begin
    traffic_credits[p].push_back(traffic_records[p][match].record);
  end

  // Records of one slice keep their order; only records of ended runs may be missing
  for (int i = 0; i < match; i++) begin
    if (traffic_records[p][0].state != RECORD_OPTIONAL &&
        !traffic_take_credit(p, traffic_records[p][0].record)) begin
      blh_top_log::error($sformatf(
                         "partition %0d: fail log record of interval %0d skipped",
                         p,
                         traffic_records[p][0].record.interval
                         ));
    end
    void'(traffic_records[p].pop_front());
  end
  void'(traffic_records[p].pop_front());
endfunction

// Sum the shift activity per partition against the budget every cycle
task traffic_activity();
  longint unsigned last_peak = 0;
  while (traffic_tracking) begin
    longint unsigned activity;
    env.wait_cycles(1);
    activity = env.scoreboard.last_activity;
    foreach (traffic_parts[i]) begin
      int unsigned p = traffic_parts[i];
      if (env.part_vif.scan_en[p] && env.part_vif.clamp[p] && activity > traffic_peak[p]) begin
        traffic_peak[p] = activity;
        traffic_peak_allowed[p] = env.scoreboard.last_allowed;
      end
    end
  end
endtask

// Check the fault reports of every partition against its run ends
function void traffic_check_reports();
  blh_top_report_t seen[PARTS][$];
  foreach (env.sm.reports[i]) seen[env.sm.reports[i].partition].push_back(env.sm.reports[i]);
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    foreach (traffic_reports[p][j]) begin
      traffic_report_t item = traffic_reports[p][j];
      if (seen[p].size() > 0 && seen[p][0].code == item.code &&
          (seen[p][0].interval == item.interval || seen[p][0].interval == item.alt_interval)) begin
        void'(seen[p].pop_front());
      end else if (item.required) begin
        blh_top_log::error($sformatf(
                           "partition %0d: no fault report code %0d interval %0d for its end %0d%s",
                           p,
                           item.code,
                           item.interval,
                           j,
                           (seen[p].size() > 0) ? $sformatf(
                               ", next report code %0d interval %0d", seen[p][0].code,
                               seen[p][0].interval) : ""
                           ));
      end
    end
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

task random_traffic();
  bit [31:0] word;
  int unsigned settle;
  int unsigned seed = 1;
  longint unsigned start;
  int unsigned resets[$];

  // Seed the draws from the run's seed, which alone does not reach $urandom here
  void'($value$plusargs("verilator+seed+%d", seed));
  void'($urandom(32'h9E37_79B9 * seed + 32'h7F4A_7C15));
  blh_top_log::info($sformatf("random traffic seed %0d", seed));

  // Every generic partition takes part; partition 0 only when it is generic
  for (int unsigned p = 0; p < PARTS; p++) begin
    if (p == 0 && env.part_vif.sample_select) continue;
    traffic_parts.push_back(p);
    traffic_member[p] = 1;
  end
  if (env.part_vif.sample_select) blh_top_log::info("partition 0 holds the sample core and stays in mission mode");
  traffic_target_runs = 1;
  traffic_pace = (PARTS > 4) ? 3 : 1;
  traffic_cycle_limit = (PARTS > 4) ? 12_000 : 400_000;
  watchdog_cycles = traffic_cycle_limit + 200_000;
  env.apb.strict_waits = 0;

  // Draw and program the first version of every partition
  traffic_sum_cost = 0;
  traffic_max_cost = 0;
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    blh_top_run run = traffic_new_version(p, 0, 0);
    traffic_versions[p].push_back(run);
    traffic_shadow[p] = 0;
    traffic_cost[p] = traffic_cfg[p].cost;
    traffic_prio[p] = traffic_cfg[p].priority_level;
    traffic_program(run);

    // Read one partition back in the large build, to save simulation time
    if (PARTS <= 4 || i == 0) env.check_programmed(run);
    env.apb.write(blh_top_regs::part_cost(p), (traffic_prio[p] << 8) | traffic_cost[p]);
    env.scoreboard.cost[p] = traffic_cost[p];
    traffic_sum_cost += traffic_cost[p];
    if (traffic_cost[p] > traffic_max_cost) traffic_max_cost = traffic_cost[p];
    if (traffic_cfg[p].source == SOURCE_TIMER) traffic_periodic_mask[p] = 1'b1;
  end

  // Let a hold settle over the longest capture window any draw can give, one
  // shift period, the deepest scan-enable pipeline, the hold's way from the
  // write to the slice and a margin
  settle = 15 + 15 + 4 * 4 + 15 + 8 + 3 + 2 + blh_pkg::UNIT_PORT_STAGES + blh_pkg::FABRIC_ONE_WAY +
      34;

  // Global settings
  traffic_hold_limit = 3000 + $urandom % 9000;
  traffic_budget = 'hFFFF;
  env.scoreboard.budget_settle = settle;

  traffic_timer_period = 4000 + $urandom % 4000;
  traffic_quiesce_timeout = 200 + $urandom % 400;
  traffic_reset_timeout = 300 + $urandom % 500;
  traffic_program_globals();
  env.scoreboard.budget_check = 1;
  blh_top_log::info($sformatf(
                    "random traffic on partitions %p: costs sum %0d, budget %0d, hold limit %0d, periodic mask %h",
                    traffic_parts,
                    traffic_sum_cost,
                    traffic_budget,
                    traffic_hold_limit,
                    traffic_periodic_mask
                    ));

  // Run the drivers in four segments, with one reset of each kind between them
  traffic_tracking = 1;
  start = env.cycle();
  foreach (traffic_parts[i]) begin
    automatic int unsigned p = traffic_parts[i];
    fork
      traffic_track(p);
    join_none
  end
  fork
    traffic_status_reads();
    traffic_tap_reads();
    traffic_activity();
    traffic_follow_ports();
  join_none
  resets = '{TRAFFIC_RESET_WARM, TRAFFIC_RESET_POR, TRAFFIC_RESET_TAP};
  resets.shuffle();
  for (int unsigned segment = 0; segment < 4; segment++) begin
    traffic_segment(segment);
    if (segment < 3) traffic_reset_phase(resets[segment]);
  end

  // Let everything drain with the timer off and the budget open
  blh_top_log::info("drivers stopped, draining");
  env.apb.write(blh_top_regs::TIMER_PERIOD, 0);
  env.apb.write(blh_top_regs::UPDATE_MASK, 0);
  traffic_write_budget(traffic_sum_cost);
  env.sm.ready_percent = 100;
  for (int unsigned waited = 0; waited < 400; waited++) begin
    env.wait_cycles(500);
    traffic_drain_log();
    env.apb.read(blh_top_regs::RUNNING, word);
    if (word != 0) continue;
    env.apb.read(blh_top_regs::PENDING, word);
    if (word == 0) break;
  end
  blh_top_log::check("PENDING at the end", word, 0);
  env.wait_cycles(300);
  traffic_drain_log();
  traffic_tracking = 0;
  env.wait_cycles(4);

  // Every record of a completed run must have come out of the fail log
  env.apb.read(blh_top_regs::FAILLOG_STATUS, word);
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    foreach (traffic_records[p][j]) begin
      if (traffic_records[p][j].state == RECORD_REQUIRED && word[31:16] == 0 &&
          !traffic_take_credit(p, traffic_records[p][j].record)) begin
        blh_top_log::error($sformatf(
                           "partition %0d: fail log record of interval %0d never arrived",
                           p,
                           traffic_records[p][j].record.interval
                           ));
      end
    end
  end
  traffic_check_reports();

  // Summary per partition
  $display("random traffic, %s build, %0d cycles: per partition runs and peak shift activity",
           BUILD_NAME, env.cycle() - start);
  $display("  part  passed failed aborted budget faulted cancelled rewrites new-version  peak/budget");
  foreach (traffic_parts[i]) begin
    int unsigned p = traffic_parts[i];
    $display("  %4d  %6d %6d %7d %6d %7d %9d %8d %11d  %4d/%0d", p, traffic_passed[p],
             traffic_failed[p], traffic_aborted[p], traffic_budget_ended[p], traffic_faulted[p],
             traffic_cancelled[p], traffic_rewrite_count[p], traffic_new_version_runs[p],
             traffic_peak[p], traffic_peak_allowed[p]);
    if (traffic_ended[p] < 2) begin
      blh_top_log::error($sformatf("partition %0d ended only %0d runs", p, traffic_ended[p]));
    end
  end
  $display("  aborts by target: %p", traffic_abort_hits);
  $display("  worst abort to clamp and reset_req: %0d cycles", traffic_worst_abort);
  $display("  boundary decreases %0d, %0d with the partition held", traffic_boundary_attempts,
           traffic_boundary_holds);
  $display("  peak shift activity %0d, budget errors %0d, fail-log records %0d, FAILLOG dropped %0d",
           env.scoreboard.peak_activity, env.scoreboard.budget_errors, traffic_log_records,
           word[31:16]);
  $display("  APB status reads %0d, TAP reads %0d", traffic_apb_reads, traffic_tap_count);
  traffic_phase_summary();
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// Random concurrent runs
// ---------------------------------------------------------------------------

blh_top_run random_runs[PARTS];
int unsigned table_version[PARTS];
blh_top_run next_runs[PARTS];
bit tracking;
int unsigned completed[PARTS];
int unsigned aborted[PARTS];
int unsigned budget_ends[PARTS];
int unsigned run_starts[PARTS];
int unsigned completed_new[PARTS];

// Follow one partition's runs and check every end
task track(int unsigned p);
  bit in_run = 0;
  bit quiesce_q = 0;
  blh_top_run run;
  blh_top_done_t done;
  while (tracking) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[p] && !quiesce_q) begin
      in_run = 1;
      run_starts[p]++;
      run = (table_version[p] > 0 && next_runs[p] != null) ? next_runs[p] : random_runs[p];
      env.arm(run, 0);
    end
    quiesce_q = env.part_vif.quiesce_req[p];
    if (env.sm.take_done(p, done)) begin
      int unsigned expected_result = MODEL_PASS;
      if (in_run) expected_result = run.model.result;
      if (done.result == MODEL_ABORTED) begin
        aborted[p]++;
      end else if (done.result == MODEL_BUDGET) begin
        budget_ends[p]++;
      end else if (in_run && done.result == expected_result) begin
        completed[p]++;
        if (run == next_runs[p]) completed_new[p]++;
        env.wait_released(p);
        env.scoreboard.check_complete(p);
      end else begin
        blh_top_log::error($sformatf(
                           "partition %0d: run ended with %0d, expected %0d%s",
                           p,
                           done.result,
                           expected_result,
                           in_run ? "" : " (no run had started)"
                           ));
      end
      if (in_run) env.disarm(p);
      env.part_vif.cfg_stop[p] = 1'b0;
      in_run = 0;
    end
  end
endtask

// Abort partition p between the launch and capture pulses of a window
task abort_between_pulses(int unsigned p, output bit done_abort);
  int unsigned waited = 0;
  longint unsigned start;
  done_abort = 0;
  env.sm.request(p);
  while (waited < 200000) begin
    env.wait_cycles(1);
    waited++;
    if (env.part_vif.clamp[p] && !env.part_vif.scan_en[p] && env.part_vif.edge_strobe[p][0] &&
        env.part_vif.capture_edge[p]) begin
      break;
    end
  end
  if (waited >= 200000) begin
    blh_top_log::error($sformatf("partition %0d: no launch pulse to abort after", p));
    return;
  end

  // Raise the abort in the cycle after the launch pulse
  env.part_vif.cfg_stop[p] = 1'b1;
  env.sm.vif.abort[p] = 1'b1;
  env.scoreboard.note_abort(p);
  start = env.cycle();
  env.wait_cycles(1);
  env.sm.vif.abort[p] = 1'b0;
  while (!(env.part_vif.reset_req[p] && env.part_vif.clamp[p] && !env.part_vif.scan_en[p] &&
           env.part_vif.tp_en[p] == '0) && env.cycle() - start < 200) begin
    env.wait_cycles(1);
  end
  blh_top_log::info(
      $sformatf(
      "partition %0d: abort after launch, clamp and reset in %0d cycles", p, env.cycle() - start));
  if (env.cycle() - start > 64) begin
    blh_top_log::error(
        $sformatf(
        "partition %0d: clamp and reset %0d cycles after the abort", p, env.cycle() - start));
  end
  done_abort = 1;
endtask

// APB and TAP write HOLD_LIMIT with the APB write swept across the TAP's
task apb_tap_same_register();
  int unsigned winners[$];
  int unsigned switches = 0;
  bit [31:0] word;
  env.tap.reset();
  for (int unsigned delay = 0; delay < 24; delay += (delay < 8) ? 1 : 4) begin
    bit [31:0] apb_value = 32'hA000_0000 | delay;
    bit [31:0] tap_value = 32'hB000_0000 | delay;
    fork
      env.tap.write(blh_top_regs::HOLD_LIMIT, tap_value);
      begin
        bit [31:0] unused;
        bit error;
        @(env.tap.update_done);
        env.wait_cycles(delay);
        env.apb.transfer(1, blh_top_regs::HOLD_LIMIT, apb_value, 4'hF, unused, error, 0);
        if (error) blh_top_log::error("APB write of HOLD_LIMIT refused");
      end
    join
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    if (word == tap_value) winners.push_back(1);
    else if (word == apb_value) winners.push_back(0);
    else
      blh_top_log::error($sformatf(
                         "HOLD_LIMIT %h after APB %h and TAP %h", word, apb_value, tap_value));
  end
  env.tap.stop();
  foreach (winners[i]) if (i > 0 && winners[i] != winners[i-1]) switches++;
  blh_top_log::info($sformatf(
                    "APB and TAP on HOLD_LIMIT: last writer per delay %p (1 is TAP)", winners));
  if (winners.size() > 0 && (winners[0] != 1 || switches != 1)) begin
    blh_top_log::error("APB against TAP on one register does not switch once from TAP to APB");
  end
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
endtask

task invariants_random();
  int unsigned parts[$];
  int unsigned sum_cost = 0;
  int unsigned max_cost = 0;
  int unsigned budget;
  int unsigned table_part;
  int unsigned abort_part;
  int unsigned budget_part;
  bit budget_step_done = 0;
  bit abort_step_done = 0;
  bit table_step_done = 0;
  bit [31:0] word;
  bit aborted_once;

  // Choose partitions and runs
  if (PARTS > 4) parts = '{1, 2, 3, 6, 9, 14};
  else parts = '{1, 2, 3};
  table_part = parts[0];
  abort_part = parts[1];
  budget_part = parts[2];
  env.apb.strict_waits = 0;
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    int unsigned cost = 1 + $urandom % 6;
    blh_top_run  run = generic_run(p, 1 + $urandom % 2, 1, 3, 3 + $urandom % 4);
    if (p == abort_part) begin
      run.cfg.pulses[0] = 2;
      run.cfg.ratio_code[0] = 2;
      run.cfg.divider = 4;
      foreach (run.entries[k]) run.entries[k].patterns = 6;
    end
    if (p == table_part) foreach (run.entries[k]) run.entries[k].patterns = 4;
    if (p == budget_part) begin
      // Keep every domain at 1:1, so the abort exit cannot split a shift between domains
      for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.ratio_code[d] = 0;
      run.cfg.divider = 2;
      foreach (run.entries[k]) run.entries[k].patterns = 8;
      cost = 2 + $urandom % 5;
    end
    run.compute();
    random_runs[p] = run;
    env.program_config(run);
    env.program_table(run);
    env.apb.write(blh_top_regs::part_cost(p), (($urandom % 4) << 8) | cost);
    env.scoreboard.cost[p] = cost;
    sum_cost += cost;
    if (cost > max_cost) max_cost = cost;
  end
  budget = max_cost + $urandom % (sum_cost - max_cost + 1);
  env.apb.write(blh_top_regs::BUDGET, budget);
  env.scoreboard.budget_write(budget);
  env.scoreboard.budget_check = 1;
  blh_top_log::info($sformatf("partitions %p, costs sum %0d, budget %0d", parts, sum_cost, budget));

  // Same register from APB and TAP, with no other APB traffic to shift the timing
  apb_tap_same_register();

  // Track every partition
  tracking = 1;
  foreach (parts[i]) begin
    automatic int unsigned p = parts[i];
    fork
      track(p);
    join_none
  end

  // Request everything from mixed sources, the last partition also from the timer
  env.apb.write(blh_top_regs::PERIODIC_MASK, 32'h1 << parts[parts.size()-1]);
  env.apb.write(blh_top_regs::TIMER_PERIOD, 3000);
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    if (p == abort_part) continue;
    case ($urandom % 3)
      0: env.sm.request(p);
      1: env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
      default: begin
        env.apb.write(blh_top_regs::KEYON_MASK, 32'h1 << p);
        env.apb.write(blh_top_regs::CMD_KEYON, 32'h1);
      end
    endcase
  end

  fork
    // Abort one partition between launch and capture
    begin
      abort_between_pulses(abort_part, aborted_once);
      abort_step_done = 1;
    end

    // Rewrite the table of a running partition; only its next run sees it
    begin
      blh_top_run changed;
      blh_generic_part_model clean;
      int unsigned waited = 0;
      while (!(env.part_vif.scan_en[table_part] && env.part_vif.quiesce_ack[table_part]) &&
             waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      changed = new(table_part);
      changed.cfg = random_runs[table_part].cfg;
      foreach (random_runs[table_part].entries[k]) begin
        changed.entries.push_back(random_runs[table_part].entries[k].copy());
      end
      changed.entries[0].golden ^= 64'h8000_0000_0000_0001;
      clean = new();
      changed.part = clean;
      changed.model = new(changed.cfg, changed.entries, changed.part, table_part);
      changed.model.run_bist();
      changed.expected_crc = changed.model.table_crc();
      env.write_entry(table_part, 0, changed.entries[0]);
      env.apb.write(blh_top_regs::window(table_part, blh_top_regs::EXPECTED_CRC),
                    changed.expected_crc);
      next_runs[table_part] = changed;
      table_version[table_part] = 1;
      blh_top_log::info($sformatf("partition %0d: table rewritten mid-run", table_part));
      table_step_done = 1;
    end

    // Lower the budget below a running partition's own cost (DR-02), after the
    // steps above, because every pending run above the new budget ends too
    begin
      int unsigned waited = 0;
      int unsigned value;
      wait (abort_step_done && table_step_done);
      env.sm.request(budget_part);
      while (!(env.part_vif.scan_en[budget_part] && env.part_vif.quiesce_ack[budget_part]) &&
             waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      value = env.scoreboard.cost[budget_part] - 1;

      // Every run above the new budget may leave through the abort exit
      foreach (parts[i]) begin
        if (env.scoreboard.cost[parts[i]] > value) env.part_vif.cfg_stop[parts[i]] = 1'b1;
      end
      env.apb.write(blh_top_regs::BUDGET, value);
      env.scoreboard.budget_write(value);
      blh_top_log::info(
          $sformatf(
          "partition %0d: budget lowered to %0d below its cost mid-run", budget_part, value));
      while (budget_ends[budget_part] == 0 && waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.apb.write(blh_top_regs::BUDGET, sum_cost);
      env.scoreboard.budget_write(sum_cost);
      budget_step_done = 1;
    end

    // Random budget writes and aborts, once the budget step is over
    begin
      wait (budget_step_done);
      for (int unsigned step = 0; step < 6; step++) begin
        bit [31:0] counted;
        env.wait_cycles(400 + $urandom % 1200);
        env.apb.read(blh_top_regs::COUNTED, counted);
        if (counted[15:0] > counted[31:16]) begin
          blh_top_log::error(
              $sformatf("COUNTED %0d above the enforced budget %0d", counted[15:0], counted[31:16]
              ));
        end
        if ($urandom % 2) begin
          int unsigned value = max_cost / 2 + $urandom % (sum_cost + 1);

          // A run above the new budget leaves through the abort exit, so stop
          // its timing check, again after the write for a run that started
          foreach (parts[i]) begin
            if (env.scoreboard.cost[parts[i]] > value) begin
              env.part_vif.cfg_stop[parts[i]] = 1'b1;
              env.scoreboard.ending[parts[i]] = 1;
            end
          end
          env.apb.write(blh_top_regs::BUDGET, value);
          env.scoreboard.budget_write(value);
          foreach (parts[i]) begin
            if (env.scoreboard.cost[parts[i]] > value && env.part_vif.quiesce_req[parts[i]]) begin
              env.part_vif.cfg_stop[parts[i]] = 1'b1;
              env.scoreboard.ending[parts[i]] = 1;
            end
          end
          blh_top_log::info($sformatf("budget written to %0d", value));
        end else begin
          int unsigned p = parts[2+$urandom%(parts.size()-2)];
          env.part_vif.cfg_stop[p] = 1'b1;
          if ($urandom % 2) begin
            env.sm.abort(p);
            env.scoreboard.note_abort(p);
          end else begin
            env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
            env.scoreboard.note_abort(p);
          end
        end
      end
      env.apb.write(blh_top_regs::BUDGET, sum_cost);
      env.scoreboard.budget_write(sum_cost);
    end
  join

  // Stop the timer, then run the rewritten table and request everything once more
  env.apb.write(blh_top_regs::TIMER_PERIOD, 0);
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.wait_cycles($urandom % 300);
    env.sm.request(p);
  end

  // Wait until nothing is pending or running
  for (int unsigned waited = 0; waited < 400; waited++) begin
    env.wait_cycles(1000);
    env.apb.read(blh_top_regs::RUNNING, word);
    if (word != 0) continue;
    env.apb.read(blh_top_regs::PENDING, word);
    if (word == 0) break;
  end
  blh_top_log::check("RUNNING at the end", word, 0);
  env.wait_cycles(200);
  tracking = 0;
  env.wait_cycles(4);

  // Check that the runs completed and the rewritten table failed its next run
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    blh_top_log::info($sformatf(
                      "partition %0d: %0d runs started, %0d completed, %0d aborted, %0d budget ends",
                      p,
                      run_starts[p],
                      completed[p],
                      aborted[p],
                      budget_ends[p]
                      ));
    if (completed[p] == 0 && aborted[p] == 0 && budget_ends[p] == 0) begin
      blh_top_log::error($sformatf("partition %0d never ended a run", p));
    end
  end
  if (budget_ends[budget_part] == 0) begin
    blh_top_log::error(
        $sformatf("partition %0d: no BUDGET end after the budget fell below its cost", budget_part
        ));
  end
  if (completed_new[table_part] == 0) begin
    blh_top_log::error($sformatf(
                       "partition %0d: no run completed with the rewritten table", table_part));
  end
  if (!aborted_once || aborted[abort_part] == 0) begin
    blh_top_log::error("the abort between launch and capture gave no ABORTED end");
  end
  blh_top_log::info($sformatf(
                    "peak shift activity %0d, budget errors %0d",
                    env.scoreboard.peak_activity,
                    env.scoreboard.budget_errors
                    ));
  env.apb.strict_waits = 1;
endtask
