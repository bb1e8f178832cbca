// Slice tests

// Points in a run at which a test acts (abort or warm reset)
typedef enum int {
  AT_IDLE,
  AT_QUIESCE_WAIT,
  AT_ACK,
  AT_CLAMP,
  AT_SCAN_ENTRY,
  AT_SHIFT,
  AT_LAUNCH,
  AT_DEAD_PRE,
  AT_BOUNDARY,
  AT_FLUSH,
  AT_RERUN_WAIT,
  AT_RERUN,
  AT_HOLD,
  AT_RESET_WAIT,
  AT_RESET_DONE,
  AT_RESET_FALL,
  AT_DONE_LOW,
  AT_ACK_LOW
} blh_slice_point_e;

// Named tests of the slice
class blh_slice_tests;
  blh_slice_env env;
  virtual blh_slice_if vif;
  int unsigned abort_bound;
  int unsigned abort_worst;
  string abort_worst_point;
  // Scan-enable pipeline depth of the runs that abort and reset tests start
  int unsigned point_se_depth;

  function new(blh_slice_env env);
    this.env = env;
    vif = env.vif;
    abort_bound = 64 - (2 + FABRIC_ROUND_TRIP);
    abort_worst = 0;
    point_se_depth = 0;
  endfunction

  static function string build_name();
    return (NUM_PARTITIONS > 4) ? "large" : "small";
  endfunction

  // Pick a legal divider for the ratios of a run
  static function int unsigned legal_divider(blh_run_config cfg);
    int unsigned options[$];
    for (int unsigned s = 1; s <= 8; s++) if (s % cfg.max_ratio() == 0) options.push_back(s);
    return options[$urandom%options.size()];
  endfunction

  // Random capture timing with every domain at 1:1
  static function void random_timing(blh_run_config cfg, int unsigned max_pulses = 2);
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      cfg.pulses[d]  = 1 + ($urandom % max_pulses);
      cfg.stagger[d] = $urandom % 4;
    end
    cfg.dead_pre  = $urandom % 4;
    cfg.dead_post = $urandom % 4;
  endfunction

  // Run a test by name; return 0 for an unknown name
  task run(string name, output bit known);
    known = 1;
    case (name)
      "bist_runs": bist_runs();
      "divider_ratios": divider_ratios();
      "capture_pulses": capture_pulses();
      "masks_weights_hold": masks_weights_hold();
      "dr01_defect": dr01_defect();
      "overhead": overhead();
      "abort_states": abort_states();
      "warm_reset_states": warm_reset_states();
      "reset_end_sweep": reset_end_sweep();
      "timeouts": timeouts();
      "ate_run": ate_run();
      "ate_short_chains": ate_short_chains();
      "x_source": x_source();
      "hold_boundary": hold_boundary();
      "hold_at_start": hold_at_start();
      "depth_bist": depth_bist();
      "depth_overhead": depth_overhead();
      "depth_abort": depth_abort();
      "depth_warm_reset": depth_warm_reset();
      "depth_por": depth_por();
      "abort_windows": abort_windows();
      "abort_start_faulted": abort_start_faulted();
      "recovery_aborts": recovery_aborts();
      "tp_en_entry": tp_en_entry();
      "recovery_status": recovery_status();
      "rerun_limit": rerun_limit_zero();
      "rerun_limit_full": rerun_limit_full();
      "ate_mask_ahead": ate_mask_ahead();
      "rerun_limit_exit": rerun_limit_exit();
      "log_stall_ratio": log_stall_ratio();
      default: known = 0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Full BIST runs
  // ---------------------------------------------------------------------------

  task bist_runs();
    blh_slice_run run;

    // Pass with several intervals
    run = env.new_run("bist_pass", 4, 1, 8);
    run.random_table(4, 1, 5);
    random_timing(run.cfg);
    run.cfg.divider = legal_divider(run.cfg);
    run.compute();
    env.run_and_check(run);

    // Fail two intervals and rerun both
    run = env.new_run("bist_fail_diag", 5, 1, 6);
    run.random_table(5, 1, 4);
    random_timing(run.cfg);
    run.cfg.diag_en = 1;
    run.golden_flip = 16'b01010;
    run.compute();
    env.run_and_check(run);

    // Rerun only the lowest failing interval
    run = env.new_run("bist_fail_first_only", 4, 1, 5);
    run.random_table(4, 2, 3);
    run.cfg.diag_en = 1;
    run.cfg.diag_first_only = 1;
    run.golden_flip = 16'b1100;
    run.compute();
    env.run_and_check(run);

    // Fail without diagnosis
    run = env.new_run("bist_fail_no_diag", 3, 2, 4);
    run.golden_flip = 16'b001;
    run.compute();
    env.run_and_check(run);

    // Run the longest chains at divider 1
    run = env.new_run("bist_full_length", 2, 2, MAX_CHAIN_LEN);
    run.cfg.divider = 1;
    run.compute();
    env.run_and_check(run, 1);

    // Run every interval of the table
    run = env.new_run("bist_sixteen_intervals", MAX_INTERVALS, 1, 3);
    run.golden_flip = 16'h8001;
    run.cfg.diag_en = 1;
    run.compute();
    env.run_and_check(run);

    // Take the longest record stall the credits allow
    env.fabric.credit_delay_min = 30;
    env.fabric.credit_delay_max = 60;
    run = env.new_run("bist_slow_credits", 4, 2, 4);
    run.golden_flip = 16'b1111;
    run.cfg.diag_en = 1;
    run.compute();
    env.run_and_check(run);
    env.fabric.credit_delay_min = 1;
    env.fabric.credit_delay_max = 6;
  endtask

  // ---------------------------------------------------------------------------
  // Divider 1 to 8 with every legal ratio mix
  // ---------------------------------------------------------------------------

  task divider_ratios();
    int unsigned mixes;
    int unsigned runs;
    mixes = 1;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) mixes *= 3;
    runs = 0;
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    for (int unsigned divider = 1; divider <= 8; divider++) begin
      for (int unsigned mix = 0; mix < mixes; mix++) begin
        blh_slice_run run;
        int unsigned  code;
        run  = env.new_run($sformatf("divider_%0d_mix_%0d", divider, mix), 1, 2, 3);
        code = mix;
        for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
          run.cfg.ratio_code[d] = code % 3;
          code /= 3;
        end
        if (divider % run.cfg.max_ratio() != 0) continue;
        run.cfg.divider = divider;
        random_timing(run.cfg);
        run.compute();
        env.run_and_check(run, 1, 20000);
        runs++;
      end
    end
    blh_slice_log::info($sformatf(
                        "divider_ratios: %0d legal divider and ratio combinations run", runs));
    env.fabric.table_latency_max = 4;
  endtask

  // ---------------------------------------------------------------------------
  // Zero to four pulses per domain
  // ---------------------------------------------------------------------------

  task capture_pulses();
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      for (int unsigned count = 0; count <= 4; count++) begin
        blh_slice_run run;
        run = env.new_run($sformatf("pulses_domain_%0d_count_%0d", d, count), 2, 2, 4);
        for (int unsigned other = 0; other < NUM_DOMAINS; other++) begin
          run.cfg.ratio_code[other] = $urandom % 3;
          run.cfg.pulses[other] = $urandom % 5;
          run.cfg.stagger[other] = $urandom % 16;
        end
        run.cfg.pulses[d] = count;
        run.cfg.dead_pre  = $urandom % 16;
        run.cfg.dead_post = $urandom % 16;
        run.cfg.divider   = (($urandom % 2) == 0) ? 4 : 8;
        run.compute();
        env.run_and_check(run, 1, 20000);
      end
    end

    // Capture in no domain, then four pulses in every domain
    for (int unsigned count = 0; count <= 4; count += 4) begin
      blh_slice_run run;
      run = env.new_run($sformatf("pulses_all_%0d", count), 2, 2, 4);
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        run.cfg.pulses[d] = count;
        run.cfg.ratio_code[d] = d % 3;
      end
      run.cfg.divider = 4;
      run.compute();
      env.run_and_check(run, 1, 20000);
    end
    env.fabric.table_latency_max = 4;
  endtask

  // ---------------------------------------------------------------------------
  // Chain masks, weights and hold fill
  // ---------------------------------------------------------------------------

  task masks_weights_hold();
    blh_slice_run run;

    // Mask some chains, weight and hold in random intervals
    for (int unsigned trial = 0; trial < 3; trial++) begin
      run = env.new_run($sformatf("mask_weight_hold_%0d", trial), 4, 3, 6);
      run.random_table(4, 2, 3, 1, 1, 1);
      run.random_chain_mask(30);
      run.random_weights();
      random_timing(run.cfg);
      run.golden_flip = 16'(trial == 2 ? 4'b0100 : 4'b0000);
      run.compute();
      env.run_and_check(run);
    end

    // Hold every threshold value with weighting on
    run = env.new_run("hold_thresholds", MAX_INTERVALS, 1, 6);
    run.random_table(MAX_INTERVALS, 1, 2, 0, 1, 0);
    for (int unsigned k = 0; k < MAX_INTERVALS; k++) run.entries[k].hold_threshold = 4'(k);
    run.random_weights();
    run.compute();
    env.run_and_check(run);

    // Mask every chain, so every signature is 0
    run = env.new_run("mask_all", 2, 2, 4);
    run.cfg.chain_mask = '1;
    run.compute();
    foreach (run.entries[k]) begin
      if (run.entries[k].golden != 0)
        blh_slice_log::error("model signature of a masked run is not 0");
    end
    env.run_and_check(run);
  endtask

  // ---------------------------------------------------------------------------
  // DR-01: the last pattern of an interval is charged to that interval
  // ---------------------------------------------------------------------------

  task dr01_case(string name, int unsigned patterns, int unsigned defect_window,
                 bit [MAX_INTERVALS-1:0] expected_bitmap);
    blh_slice_run run;
    int unsigned rerun_interval;
    int unsigned rerun_pattern;
    bit found;
    run = env.new_run(name, 2, patterns, 6);
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) run.cfg.pulses[d] = 1;
    run.cfg.diag_en = 1;
    run.defect_enable = 1;
    run.defect_chain = $urandom % NUM_CHAINS;
    run.defect_position = $urandom % 6;
    run.defect_window = defect_window;
    run.compute();

    // Check the model's expectation before running
    if (run.model.fail_bitmap != expected_bitmap) begin
      blh_slice_log::error(
          $sformatf(
          "model bitmap %h for the defect, test expects %h", run.model.fail_bitmap, expected_bitmap
          ));
    end
    env.run_and_check(run);

    // Find the rerun record of the defect's pattern
    rerun_interval = (defect_window < patterns) ? 0 : 1;
    rerun_pattern = defect_window % patterns;
    found = 0;
    foreach (env.fabric.records[i]) begin
      blh_fail_record_t record;
      record = env.fabric.records[i];
      if (record.kind == RECORD_PATTERN && record.interval == INTERVAL_W'(rerun_interval) &&
          record.pattern == PATTERN_W'(rerun_pattern)) begin
        found = 1;
        if (patterns == 1 && record.actual == run.entries[rerun_interval].golden) begin
          blh_slice_log::error(
              "rerun record of the defect's pattern shows the fault-free signature");
        end
      end
    end
    if (!found) blh_slice_log::error("no rerun record names the defect's pattern");
    if (env.fabric.dones.size() > 0 && env.fabric.dones[0].fail_bitmap != expected_bitmap) begin
      blh_slice_log::error(
          $sformatf(
          "bitmap %h, the defect fails only %h", env.fabric.dones[0].fail_bitmap, expected_bitmap));
    end
  endtask

  task dr01_defect();
    dr01_case("dr01_last_of_interval_0", 1, 0, 16'b01);
    dr01_case("dr01_last_of_run", 1, 1, 16'b10);
    dr01_case("dr01_three_patterns", 3, 2, 16'b01);
  endtask

  // ---------------------------------------------------------------------------
  // Per-pattern overhead at divider 2
  // ---------------------------------------------------------------------------

  task overhead();
    blh_slice_run run;
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    run = env.new_run("overhead_divider_2", 2, 4, 8);
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      run.cfg.ratio_code[d] = 0;
      run.cfg.pulses[d] = 2;
      run.cfg.stagger[d] = d;
    end
    run.cfg.dead_pre  = 1;
    run.cfg.dead_post = 1;
    run.cfg.divider   = 2;
    run.compute();
    env.overhead_worst   = -1000;
    env.overhead_samples = 0;
    env.run_and_check(run, 1);
    $display(
        "OVERHEAD %s build: worst %0d cycles per pattern over %0d patterns, spec formula %0d, limit 8",
        build_name(), env.overhead_worst, env.overhead_samples, run.model.overhead());
    if (env.overhead_samples == 0) blh_slice_log::error("no pattern overhead was measured");
    if (env.overhead_worst > 8) blh_slice_log::error("per-pattern overhead above 8 cycles");
    if (env.overhead_worst != run.model.overhead()) begin
      blh_slice_log::error("per-pattern overhead differs from the capture timing formula");
    end
    env.fabric.table_latency_max = 4;
  endtask

  // ---------------------------------------------------------------------------
  // Reaching a point of a run
  // ---------------------------------------------------------------------------

  // Start a run set up so that the point occurs, with the partition ready
  task start_point_run(blh_slice_point_e point, string name, output blh_slice_run run);
    blh_tb_part_knobs_t knobs;
    knobs = vif.knobs;
    knobs.fence = HANDSHAKE_DEFAULT;
    knobs.reset = HANDSHAKE_DEFAULT;
    case (point)
      AT_QUIESCE_WAIT: knobs.fence.rise_latency = 40;
      AT_RESET_WAIT: knobs.reset.rise_latency = 40;
      AT_RESET_FALL: knobs.reset.fall_latency = 40;
      AT_ACK_LOW: knobs.fence.fall_latency = 40;
      default: ;
    endcase
    vif.knobs = knobs;
    env.fabric.grant_hold = (point == AT_RERUN_WAIT);
    env.fabric.table_hold = 0;

    run = env.new_run(name, 2, 2, 4);
    run.cfg.pulses[0] = 2;
    run.cfg.se_depth = point_se_depth;
    if (point == AT_LAUNCH) begin
      run.cfg.ratio_code[0] = 2;
      run.cfg.divider = 4;
    end
    if (point == AT_DEAD_PRE) run.cfg.dead_pre = 8;
    if (point == AT_RERUN_WAIT || point == AT_RERUN) begin
      run.cfg.diag_en = 1;
      run.golden_flip = 16'b01;
    end
    run.compute();
    env.start_run(run);
  endtask

  // Return 1 once the point has been reached in this cycle
  function bit point_reached(blh_slice_point_e point, int unsigned offset, blh_slice_run run);
    blh_slice_monitor monitor;
    longint now;
    int unsigned length;
    monitor = env.monitor;
    now = env.now;
    length = run.cfg.chain_length;
    case (point)
      AT_QUIESCE_WAIT: return monitor.quiesce_rise >= 0 && now >= monitor.quiesce_rise + 3;
      AT_ACK: return monitor.ack_rise >= 0 && now >= monitor.ack_rise + offset;
      AT_CLAMP: return monitor.clamp_rise >= 0 && now >= monitor.clamp_rise + offset;
      AT_SCAN_ENTRY: return monitor.scan_rise >= 0;
      AT_SHIFT: return monitor.shifts >= 2;
      AT_LAUNCH: return monitor.captures >= 1;
      AT_DEAD_PRE: return monitor.shifts >= length && now >= monitor.last_shift + 2;
      AT_BOUNDARY: begin
        if (env.fabric.prefetch_count >= 2) env.fabric.table_hold = 1;
        return env.fabric.table_hold && monitor.shifts >= 2 * length &&
            now >= monitor.last_shift + 20;
      end
      AT_FLUSH: return monitor.shifts >= run.total_patterns() * length + 1;
      AT_RERUN_WAIT: return vif.up.status.rerun_req && now >= monitor.last_shift + 5;
      AT_RERUN: return monitor.shifts >= (run.total_patterns() + 1) * length + 2;
      AT_HOLD: begin
        if (monitor.shifts >= length + 1) env.fabric.hold = 1;
        return env.fabric.hold && vif.up.status.stopped;
      end
      AT_RESET_WAIT: return monitor.reset_rise >= 0 && now >= monitor.reset_rise + 3;
      AT_RESET_DONE: return monitor.done_rise >= 0;
      AT_RESET_FALL: return monitor.reset_fall >= 0 && now >= monitor.reset_fall + 3;
      AT_DONE_LOW: return monitor.done_fall >= 0;
      AT_ACK_LOW: return monitor.quiesce_fall >= 0 && now >= monitor.quiesce_fall + 3;
      default: return 1;
    endcase
  endfunction

  // Wait for a point; return 0 if the run ended first
  task wait_point(blh_slice_point_e point, int unsigned offset, blh_slice_run run,
                  output bit reached);
    int unsigned count;
    reached = 0;
    count   = 0;
    while (count < 20000) begin
      if (point_reached(point, offset, run)) begin
        reached = 1;
        return;
      end
      if (env.fabric.dones.size() > 0) break;
      env.wait_cycles(1);
      count++;
    end
    blh_slice_log::error($sformatf("point %s was never reached", point.name()));
  endtask

  // Points that the abort test visits, with their offsets
  function void abort_points(ref blh_slice_point_e points[$], ref int unsigned offsets[$]);
    blh_slice_point_e later_points[$];
    later_points_of(later_points);
    points.delete();
    offsets.delete();
    points.push_back(AT_QUIESCE_WAIT);
    offsets.push_back(0);
    for (int unsigned k = 0; k <= 5; k++) begin
      points.push_back(AT_ACK);
      offsets.push_back(k);
    end
    for (int unsigned k = 0; k <= 1; k++) begin
      points.push_back(AT_CLAMP);
      offsets.push_back(k);
    end
    foreach (later_points[i]) begin
      points.push_back(later_points[i]);
      offsets.push_back(0);
    end
  endfunction

  // Points after the clamp has risen, in run order
  static function void later_points_of(ref blh_slice_point_e points[$]);
    points = '{
        AT_SCAN_ENTRY,
        AT_SHIFT,
        AT_LAUNCH,
        AT_DEAD_PRE,
        AT_BOUNDARY,
        AT_FLUSH,
        AT_RERUN_WAIT,
        AT_RERUN,
        AT_HOLD,
        AT_RESET_WAIT,
        AT_RESET_DONE,
        AT_RESET_FALL,
        AT_DONE_LOW,
        AT_ACK_LOW
    };
  endfunction

  // Return 1 for points inside the bounded abort path (acknowledge seen until reset_done rises)
  static function bit bounded_point(blh_slice_point_e point);
    return !(point inside {AT_IDLE, AT_QUIESCE_WAIT, AT_ACK, AT_RESET_DONE, AT_RESET_FALL,
                           AT_DONE_LOW, AT_ACK_LOW});
  endfunction

  // Put the fabric and partition knobs back to their defaults
  task restore_defaults();
    blh_tb_part_knobs_t knobs;
    knobs = vif.knobs;
    knobs.fence = HANDSHAKE_DEFAULT;
    knobs.reset = HANDSHAKE_DEFAULT;
    knobs.cg_check_off = 1'b0;
    vif.knobs = knobs;
    env.fabric.grant_hold = 0;
    env.fabric.table_hold = 0;
    env.fabric.hold = 0;
    vif.cfg_stop = 1'b0;
    vif.cfg_active = 1'b0;
    env.monitor.abort_watch = 0;
    env.monitor.stop();
  endtask

  // ---------------------------------------------------------------------------
  // Abort in every sequencer state
  // ---------------------------------------------------------------------------

  task abort_states();
    blh_slice_point_e points[$];
    int unsigned offsets[$];
    abort_points(points, offsets);

    // Abort with nothing running
    env.fabric.clear_observations();
    env.fabric.abort_request = 1;
    env.wait_cycles(200);
    if (env.fabric.dones.size() != 0) blh_slice_log::error("abort with no run gave a done");

    foreach (points[i]) begin
      abort_at(points[i], offsets[i], (i % 5) == 3);
    end
    $display("ABORT %s build: worst %0d cycles to clamp and reset_req (%s), bound %0d",
             build_name(), abort_worst, abort_worst_point, abort_bound);
  endtask

  task abort_at(blh_slice_point_e point, int unsigned offset, bit budget);
    blh_slice_run run;
    bit reached;
    bit seen;
    string name;
    longint abort_cycle;
    blh_result_e expected;
    name = $sformatf("abort_%s_%0d", point.name(), offset);
    if (budget) name = {name, "_budget"};
    start_point_run(point, name, run);
    wait_point(point, offset, run, reached);
    if (!reached) begin
      restore_defaults();
      env.wait_released(5000);
      return;
    end

    // Abort and watch the ports
    env.fabric.abort_request = 1;
    env.fabric.abort_budget_request = budget;
    env.wait_cycles(1);
    abort_cycle  = env.fabric.abort_cycle;
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.monitor.watch_abort(abort_cycle, bounded_point(point) || point == AT_ACK);
    if (point == AT_BOUNDARY) begin
      env.wait_cycles(5);
      env.fabric.table_hold = 0;
    end
    env.fabric.grant_hold = 0;
    env.wait_done(20000, seen);

    // Check the outcome
    expected = budget ? RESULT_BUDGET : RESULT_ABORTED;
    if (seen && env.fabric.dones[0].result != expected) begin
      blh_slice_log::error($sformatf(
                           "result %s after an abort, expected %s",
                           env.fabric.dones[0].result.name(),
                           expected.name()
                           ));
    end
    if (env.monitor.abort_reached < 0) begin
      blh_slice_log::error("the partition never reached a safe state after the abort");
    end else if (bounded_point(point) || (point == AT_ACK && env.monitor.clamp_rise >= 0)) begin
      int unsigned latency;
      latency = int'(env.monitor.abort_reached - abort_cycle);
      blh_slice_log::info($sformatf("%s: clamp and reset_req after %0d cycles", name, latency));
      if (latency > abort_bound) begin
        blh_slice_log::error(
            $sformatf(
            "clamp and reset_req %0d cycles after the abort, bound %0d", latency, abort_bound));
      end
      if (latency > abort_worst) begin
        abort_worst = latency;
        abort_worst_point = name;
      end
    end else if (point == AT_QUIESCE_WAIT || point == AT_ACK) begin
      int unsigned latency;
      latency = int'(env.monitor.abort_reached - abort_cycle);
      blh_slice_log::info($sformatf("%s: quiesce_req withdrawn after %0d cycles", name, latency));
      if (latency > abort_bound) begin
        blh_slice_log::error(
            $sformatf(
            "quiesce_req withdrawn %0d cycles after the abort, bound %0d", latency, abort_bound));
      end
    end
    if (env.monitor.records_prefix_check(env.fabric.records) != 0) begin
      blh_slice_log::error("records before the abort differ from the model");
    end
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();
  endtask

  `include "blh_slice_tests_reset.svh"

  // ---------------------------------------------------------------------------
  // Warm reset in every sequencer state
  // ---------------------------------------------------------------------------

  task warm_reset_states();
    blh_slice_point_e points[$];
    int unsigned offsets[$];
    abort_points(points, offsets);

    // Reset with nothing running
    warm_reset_at(AT_IDLE, 0);
    foreach (points[i]) warm_reset_at(points[i], offsets[i]);
    warm_reset_faulted();
  endtask

  // Apply the warm reset sequence and release the frozen-output checks after it
  task apply_warm_reset(int unsigned low_cycles);
    blh_tb_part_knobs_t knobs;
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b1;
    vif.knobs = knobs;
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.fabric.warm_reset(low_cycles);
    env.wait_cycles(1);
    while (env.fabric.warm_reset_busy()) env.wait_cycles(1);
    env.wait_cycles(2);
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b0;
    vif.knobs = knobs;
  endtask

  task warm_reset_at(blh_slice_point_e point, int unsigned offset);
    blh_slice_run run;
    bit reached;
    bit expect_recovery;
    bit expect_kept;
    bit released;
    blh_part_ctrl_t frozen;
    blh_slice_done_t delivered[$];
    string name;
    name = $sformatf("warm_reset_%s_%0d", point.name(), offset);
    blh_slice_log::context_name = name;
    env.fabric.clear_observations();
    if (point != AT_IDLE) begin
      start_point_run(point, name, run);
      wait_point(point, offset, run, reached);
      if (!reached) begin
        restore_defaults();
        env.wait_released(5000);
        return;
      end
    end
    env.fabric.grant_hold = 0;
    env.fabric.table_hold = 0;
    env.fabric.hold = 0;
    env.fabric.dones.delete();
    apply_warm_reset(3 + $urandom % 8);

    // Decide from the ports in the first frozen cycle. The partition is out
    // of service with clamp high, or with clamp fallen in the release and
    // quiesce_req still high. A run released further is in its release wait.
    frozen = env.monitor.frozen;
    released = point != AT_IDLE && env.monitor.clamp_fall >= 0 &&
        env.monitor.clamp_fall <= env.monitor.freeze_start;
    expect_recovery = frozen.clamp || (released && frozen.quiesce_req);
    expect_kept = released && !frozen.quiesce_req;
    if (env.monitor.frozen_out_of_service != expect_recovery) begin
      blh_slice_log::error($sformatf(
                           "status out_of_service %0b at the freeze, ports say %0b",
                           env.monitor.frozen_out_of_service,
                           expect_recovery
                           ));
    end

    // Wait for the recovery to end, or check that nothing reports
    if (expect_recovery) begin
      bit seen;
      env.wait_done(5000, seen);
      if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
        blh_slice_log::error(
            $sformatf(
            "recovery ended with %s, expected RECOVERED", env.fabric.dones[0].result.name()));
      end

      // The slice reports the recovery, and a recovery that completes never reports faulted
      if (seen && env.fabric.recovering_cycles == 0) begin
        blh_slice_log::error("status recovering never set during the recovery");
      end
      if (seen && env.fabric.dones[0].result == RESULT_RECOVERED && env.fabric.faulted_cycles != 0) begin
        blh_slice_log::error($sformatf(
                             "status faulted set for %0d cycles of a recovery that completed",
                             env.fabric.faulted_cycles
                             ));
      end
    end else if (expect_kept) begin
      // The guard keeps the end of a run in its release wait, and the slice
      // sends it once after the thaw with the run's own result. Leave out a
      // copy that the reset cleared between the fabric port and sm_done.
      env.wait_cycles(300);
      ends_at_done(delivered);
      if (delivered.size() != 1) begin
        blh_slice_log::error($sformatf(
                             "%0d dones for a run in its release wait at the warm reset",
                             delivered.size()
                             ));
      end else if (int'(delivered[0].result) != int'(run.model.result)) begin
        blh_slice_log::error($sformatf(
                             "kept run end %s, the model gives %s",
                             delivered[0].result.name(),
                             run.model.result.name()
                             ));
      end
    end else begin
      env.wait_cycles(300);
      if (env.fabric.dones.size() != 0) begin
        blh_slice_log::error($sformatf(
                             "done %s after a warm reset of a partition in service",
                             env.fabric.dones[0].result.name()
                             ));
      end
    end
    blh_slice_log::info($sformatf(
                        "%s: out of service at the freeze %0b, done %s",
                        name,
                        env.monitor.frozen_out_of_service,
                        (env.fabric.dones.size() > 0) ? env.fabric.dones[0].result.name() : "none"
                        ));
    restore_defaults();
    env.wait_released(5000);
    env.wait_cycles(4);
    ends_at_done(delivered);
    if (delivered.size() > 1) blh_slice_log::error("more than one done after a warm reset");
    env.check_counters();
  endtask

  // Start a run whose reset_done never rises, so that it ends with
  // RESET_TIMEOUT and leaves the partition faulted
  task fault_by_reset_timeout(string name, output bit seen);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    run = env.new_run(name, 1, 1, 4);
    run.compute();
    vif.glb_cfg.reset_timeout = 16'd40;
    knobs = vif.knobs;
    knobs.reset.never_rise = 1'b1;
    vif.knobs = knobs;
    env.start_run(run);
    env.wait_done(20000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RESET_TIMEOUT) begin
      blh_slice_log::error($sformatf(
                           "result %s, expected RESET_TIMEOUT", env.fabric.dones[0].result.name()));
    end
  endtask

  // A faulted partition stays faulted through a warm reset and leaves by
  // recover. Its RESET_TIMEOUT end comes once at sm_done, so when the reset
  // clears it on its way from the slice, the slice sends it again.
  task warm_reset_faulted();
    blh_tb_part_knobs_t knobs;
    bit seen;
    bit resend;
    longint end_cycle;
    fault_by_reset_timeout("warm_reset_faulted", seen);
    end_cycle = seen ? env.fabric.done_cycles[0] : 0;
    env.fabric.clear_observations();
    apply_warm_reset(5);
    resend = seen && !end_reaches_done(end_cycle);
    env.wait_cycles(200);
    blh_slice_log::info($sformatf(
                        "warm_reset_faulted: reset %0d cycles after the end left the slice, %s",
                        env.fabric.reset_cycle - end_cycle,
                        resend ? "sent again" : "already at sm_done"
                        ));
    if (!vif.up.status.faulted) blh_slice_log::error("faulted flag lost in a warm reset");
    if (!(vif.clamp && vif.quiesce_req && vif.reset_req)) begin
      blh_slice_log::error("a faulted partition's outputs were not held through the warm reset");
    end
    if (resend && (env.fabric.dones.size() != 1 ||
                   env.fabric.dones[0].result != RESULT_RESET_TIMEOUT)) begin
      blh_slice_log::error($sformatf(
                           "%0d ends after a reset that cleared the RESET_TIMEOUT end, expected it once",
                           env.fabric.dones.size()
                           ));
    end
    if (!resend && env.fabric.dones.size() != 0) blh_slice_log::error("done from a faulted partition");

    // Repair the reset controller and recover
    knobs = vif.knobs;
    knobs.reset.never_rise = 1'b0;
    vif.knobs = knobs;
    env.fabric.clear_observations();
    env.fabric.recover_request = 1;
    env.wait_done(5000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
      blh_slice_log::error(
          $sformatf("recover ended with %s, expected RECOVERED", env.fabric.dones[0].result.name()
          ));
    end
    vif.glb_cfg.reset_timeout = 16'hFFFF;
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Timeouts, with the acknowledge in the timeout cycle
  // ---------------------------------------------------------------------------

  typedef enum int {
    WAIT_QUIESCE_HIGH,
    WAIT_RESET_HIGH,
    WAIT_RESET_LOW
  } wait_e;

  // Run once with one acknowledge latency; return the result
  task timeout_run(wait_e kind, int unsigned timeout, int unsigned latency,
                   output blh_result_e result);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    bit seen;
    run = env.new_run($sformatf("timeout_%s_%0d_latency_%0d", kind.name(), timeout, latency), 1, 1,
                      2);
    run.compute();
    knobs = vif.knobs;
    knobs.fence = HANDSHAKE_DEFAULT;
    knobs.reset = HANDSHAKE_DEFAULT;
    if (kind == WAIT_QUIESCE_HIGH) begin
      knobs.fence.rise_latency = 16'(latency);
      vif.glb_cfg.quiesce_timeout = 16'(timeout);
    end else if (kind == WAIT_RESET_HIGH) begin
      knobs.reset.rise_latency  = 16'(latency);
      vif.glb_cfg.reset_timeout = 16'(timeout);
    end else begin
      knobs.reset.fall_latency  = 16'(latency);
      vif.glb_cfg.reset_timeout = 16'(timeout);
    end
    vif.knobs = knobs;
    env.start_run(run);
    env.wait_done(20000, seen);
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    result = seen ? env.fabric.dones[0].result : RESULT_NONE;

    // Check what a timeout leaves at the ports
    if (result == RESULT_QUIESCE_TIMEOUT) begin
      if (env.monitor.clamp_rise >= 0) blh_slice_log::error("clamp rose in a quiesce timeout");
    end else if (result == RESULT_RESET_TIMEOUT) begin
      env.wait_cycles(20);
      knobs = vif.knobs;
      knobs.reset = HANDSHAKE_DEFAULT;
      vif.knobs = knobs;
      if (!vif.up.status.faulted) blh_slice_log::error("not faulted after a reset timeout");
      if (!(vif.clamp && vif.quiesce_req))
        blh_slice_log::error("outputs not held after a reset timeout");
      env.fabric.dones.delete();
      env.fabric.recover_request = 1;
      env.wait_done(5000, seen);
      if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
        blh_slice_log::error(
            $sformatf("recover ended with %s, expected RECOVERED", env.fabric.dones[0].result.name()
            ));
      end
    end else if (result == RESULT_PASS) begin
      monitor_ok(run);
    end
    restore_defaults();
    env.wait_released(5000);
    vif.glb_cfg.quiesce_timeout = 16'hFFFF;
    vif.glb_cfg.reset_timeout   = 16'hFFFF;
    env.check_counters();
  endtask

  // Check a completed run against its model
  task monitor_ok(blh_slice_run run);
    env.monitor.run = run;
    env.monitor.check_records(env.fabric.records, run.model.records.size());
  endtask

  // Sweep the latency across the timeout and find where the acknowledge stops winning
  task timeout_sweep(wait_e kind, int unsigned timeout, blh_result_e timeout_result,
                     output int offset);
    int last_pass;
    int first_fail;
    last_pass  = -1;
    first_fail = -1;
    for (int latency = int'(timeout) - 8; latency <= int'(timeout) + 2; latency++) begin
      blh_result_e result;
      if (latency < 0) continue;
      timeout_run(kind, timeout, latency, result);
      if (result == RESULT_PASS) begin
        last_pass = latency;
        if (first_fail >= 0) begin
          blh_slice_log::error(
              $sformatf(
              "%s: latency %0d passes after %0d timed out", kind.name(), latency, first_fail));
        end
      end else if (result == timeout_result) begin
        if (first_fail < 0) first_fail = latency;
      end else begin
        blh_slice_log::error($sformatf(
                             "%s: latency %0d ended with %s", kind.name(), latency, result.name()));
      end
    end
    offset = last_pass - int'(timeout);
    blh_slice_log::info($sformatf(
                        "TIMEOUT %s timeout %0d: last acknowledge latency that wins %0d (offset %0d)",
                        kind.name(),
                        timeout,
                        last_pass,
                        offset
                        ));
    if (last_pass < 0 || first_fail != last_pass + 1) begin
      blh_slice_log::error($sformatf("%s: no clean boundary between pass and timeout", kind.name()
                           ));
    end
  endtask

  task timeouts();
    int offset_short;
    int offset_long;
    blh_result_e result;
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    bit seen;

    // Sweep each wait at two timeouts; the boundary moves with the timeout
    for (int kind = 0; kind < 3; kind++) begin
      blh_result_e timeout_result;
      timeout_result = (kind == WAIT_QUIESCE_HIGH) ? RESULT_QUIESCE_TIMEOUT : RESULT_RESET_TIMEOUT;
      timeout_sweep(wait_e'(kind), 12, timeout_result, offset_short);
      timeout_sweep(wait_e'(kind), 30, timeout_result, offset_long);
      if (offset_short != offset_long) begin
        blh_slice_log::error($sformatf(
                             "%s: boundary offset %0d at timeout 12 but %0d at 30",
                             wait_e'(kind),
                             offset_short,
                             offset_long
                             ));
      end
      if (offset_short < -6 || offset_short > -2) begin
        blh_slice_log::error($sformatf(
                             "%s: acknowledge must arrive %0d cycles before expiry, outside the synchronizer and register allowance",
                             wait_e'(kind),
                             -offset_short
                             ));
      end
    end

    // A timeout of 0 expires in the first cycle of the wait
    timeout_run(WAIT_QUIESCE_HIGH, 0, 0, result);
    if (result != RESULT_QUIESCE_TIMEOUT) begin
      blh_slice_log::error($sformatf("quiesce timeout 0 gave %s", result.name()));
    end

    // Acknowledge high before the request
    stuck_run("ack_stuck_before", 1, 0, RESULT_ACK_STUCK);
    if (env.monitor.quiesce_rise >= 0)
      blh_slice_log::error("quiesce_req rose with the acknowledge stuck high");

    // Acknowledge that never falls after release
    stuck_run("ack_stuck_after", 2, 0, RESULT_ACK_STUCK);

    // reset_done high before the request
    stuck_run("reset_done_stuck", 0, 1, RESULT_RESET_TIMEOUT);

    // reset_done that never rises, recovered twice
    run = env.new_run("reset_never", 1, 1, 2);
    run.compute();
    vif.glb_cfg.reset_timeout = 16'd30;
    knobs = vif.knobs;
    knobs.reset.never_rise = 1'b1;
    vif.knobs = knobs;
    env.start_run(run);
    env.wait_done(20000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RESET_TIMEOUT) begin
      blh_slice_log::error($sformatf("reset never done gave %s", env.fabric.dones[0].result.name()
                           ));
    end
    env.fabric.dones.delete();
    env.fabric.recover_request = 1;
    env.wait_done(5000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RESET_TIMEOUT) begin
      blh_slice_log::error(
          $sformatf("recover with reset still stuck gave %s", env.fabric.dones[0].result.name()));
    end
    knobs = vif.knobs;
    knobs.reset.never_rise = 1'b0;
    vif.knobs = knobs;
    env.fabric.dones.delete();
    env.fabric.recover_request = 1;
    env.wait_done(5000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
      blh_slice_log::error($sformatf("recover gave %s", env.fabric.dones[0].result.name()));
    end
    vif.glb_cfg.reset_timeout = 16'hFFFF;
    restore_defaults();
    env.wait_released(5000);

    // A recover for a partition that is not faulted does nothing
    env.fabric.dones.delete();
    env.fabric.recover_request = 1;
    env.wait_cycles(200);
    if (env.fabric.dones.size() != 0)
      blh_slice_log::error("recover of a healthy partition gave a done");
    env.check_counters();
  endtask

  // Run with a stuck acknowledge; fence 1 is stuck high, 2 never falls; reset 1 is stuck high
  task stuck_run(string name, int unsigned fence, int unsigned reset, blh_result_e expected);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    bit seen;
    run = env.new_run(name, 1, 1, 2);
    run.compute();
    vif.glb_cfg.quiesce_timeout = 16'd25;
    vif.glb_cfg.reset_timeout = 16'd25;
    knobs = vif.knobs;
    knobs.fence.stuck_high = (fence == 1);
    knobs.fence.never_fall = (fence == 2);
    knobs.reset.stuck_high = (reset == 1);
    vif.knobs = knobs;
    env.start_run(run);
    env.wait_done(20000, seen);
    vif.cfg_active = 1'b0;
    if (seen && env.fabric.dones[0].result != expected) begin
      blh_slice_log::error(
          $sformatf(
          "%s gave %s, expected %s", name, env.fabric.dones[0].result.name(), expected.name()));
    end
    env.wait_cycles(20);
    if (fence == 2 && monitor_mission() == 0)
      blh_slice_log::error("outputs not at mission values after ACK_STUCK");
    if (reset == 1) begin
      if (!(vif.clamp && vif.quiesce_req && !vif.reset_req)) begin
        blh_slice_log::error("outputs not held after reset_done stuck high");
      end
      knobs = vif.knobs;
      knobs.reset.stuck_high = 1'b0;
      vif.knobs = knobs;
      env.fabric.dones.delete();
      env.fabric.recover_request = 1;
      env.wait_done(5000, seen);
      if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
        blh_slice_log::error($sformatf("recover gave %s", env.fabric.dones[0].result.name()));
      end
    end
    knobs = vif.knobs;
    knobs.fence.stuck_high = 1'b0;
    knobs.fence.never_fall = 1'b0;
    vif.knobs = knobs;
    vif.glb_cfg.quiesce_timeout = 16'hFFFF;
    vif.glb_cfg.reset_timeout = 16'hFFFF;
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();
  endtask

  function bit monitor_mission();
    return env.monitor.port_ctrl() == PART_CTRL_MISSION;
  endfunction

  // ---------------------------------------------------------------------------
  // ATE run to its final unload
  // ---------------------------------------------------------------------------

  task ate_run();
    int unsigned codes[$];
    codes.push_back(0);
    if (NUM_GROUPS >= 2) codes.push_back(1);
    if (NUM_GROUPS >= 4) codes.push_back(2);
    foreach (codes[i]) begin
      blh_slice_run run;
      int unsigned  groups;
      run = env.new_run($sformatf("ate_groups_%0d", 1 << codes[i]), 2, 3, 6);
      groups = 1 << codes[i];
      run.cfg.ate_mode = 1;
      run.cfg.ate_count_code = codes[i];
      run.cfg.ate_base = (NUM_GROUPS - groups) & ~(groups - 1);
      run.cfg.ate_init_cycles = 3 + i;
      random_timing(run.cfg);
      run.compute();
      if (!$value$plusargs("ATE_IN_PERCENT=%d", env.fabric.ate_in_percent)) begin
        env.fabric.ate_in_percent = 60 + 20 * i;
      end
      env.run_and_check(run, 0, 100000);
      if (!env.fabric.ate_was_active) blh_slice_log::error("ate_active never set in an ATE run");
      if (env.fabric.ate_base_seen != run.cfg.ate_base ||
          env.fabric.ate_count_seen != run.cfg.ate_count_code) begin
        blh_slice_log::error($sformatf(
                             "status shows ATE groups base %0d count code %0d, run has %0d and %0d",
                             env.fabric.ate_base_seen,
                             env.fabric.ate_count_seen,
                             run.cfg.ate_base,
                             run.cfg.ate_count_code
                             ));
      end
    end
    env.fabric.ate_in_percent = 80;
  endtask

  // ATE runs whose loads are so short that the next mask words arrive before the last mask is taken
  task ate_short_chains();
    for (int unsigned length = 1; length <= 2; length++) begin
      blh_slice_run run;
      run = env.new_run($sformatf("ate_short_chains_%0d", length), 1, 4, length);
      run.cfg.ate_mode = 1;
      run.cfg.ate_count_code = 0;
      run.cfg.ate_base = 0;
      run.cfg.ate_init_cycles = 0;
      run.cfg.divider = 1;
      random_timing(run.cfg);
      run.compute();
      env.fabric.ate_in_percent = 100;
      env.run_and_check(run, 0, 100000);
    end
    env.fabric.ate_in_percent = 80;
  endtask

  // ---------------------------------------------------------------------------
  // X sources
  // ---------------------------------------------------------------------------

  task x_source();
    blh_slice_run run;
    int unsigned  chain;
    chain = $urandom % NUM_CHAINS;

    // Unmasked X gives a flagged mismatch and the run ends
    run = env.new_run("x_unmasked", 4, 4, 5);
    run.x_chains[chain] = 1'b1;
    run.compute();
    if (run.model.result != MODEL_FAIL) blh_slice_log::error("model does not fail an unmasked X");
    env.run_and_check(run);
    if (env.fabric.dones.size() > 0 && env.fabric.dones[0].result != RESULT_FAIL) begin
      blh_slice_log::error("an unmasked X source was not flagged");
    end

    // Masking the X chain passes
    run = env.new_run("x_masked", 2, 2, 5);
    run.x_chains[chain] = 1'b1;
    run.cfg.chain_mask[chain] = 1'b1;
    run.compute();
    if (run.model.result != MODEL_PASS) blh_slice_log::error("model fails a masked X");
    env.run_and_check(run);
  endtask

  // ---------------------------------------------------------------------------
  // Hold landing on an interval boundary
  // ---------------------------------------------------------------------------

  task hold_boundary();
    blh_slice_run run;
    longint start;
    longint windows[$];
    longint boundary;
    int unsigned length;
    int unsigned worst_stop;
    int unsigned stop_bound;
    length = 4;
    env.fabric.table_latency_min = 2;
    env.fabric.table_latency_max = 2;
    env.fabric.credit_delay_min = 2;
    env.fabric.credit_delay_max = 2;
    env.fabric.snap_gap_percent = 0;

    // Find the boundary window of interval 0 in a run without hold
    run = make_hold_run("hold_reference");
    env.start_run(run, 0, 0);
    start = env.fabric.start_cycle;
    windows.delete();
    begin
      int unsigned seen_windows;
      bit seen;
      seen_windows = 0;
      while (env.fabric.dones.size() == 0 && env.now < start + 20000) begin
        if (env.monitor.windows != seen_windows) begin
          seen_windows = env.monitor.windows;
          windows.push_back(env.monitor.first_capture_of_window);
        end
        env.wait_cycles(1);
      end
      env.wait_done(10, seen);
    end
    vif.cfg_active = 1'b0;
    env.monitor.check_complete(env.fabric.dones[0], env.fabric.records, env.fabric.ate_out_words);
    env.wait_released(5000);
    if (windows.size() < 3) begin
      blh_slice_log::error("reference run shows too few capture windows");
      return;
    end
    boundary   = windows[1] - start;
    // The slice's boundary flop on the hold input adds one cycle
    stop_bound = run.model.overhead() + 2 * run.cfg.divider + 4;
    worst_stop = 0;

    // Hold at every cycle around the boundary window
    for (
        int offset = -3 * int'(run.cfg.divider);
        offset <= int'((length + 3) * run.cfg.divider);
        offset++
    ) begin
      bit seen;
      longint hold_at;
      longint stopped_at;
      int unsigned held;
      run = make_hold_run($sformatf("hold_offset_%0d", offset));
      env.start_run(run, 0, 0);
      start   = env.fabric.start_cycle;
      hold_at = start + boundary + offset;
      while (env.now < hold_at) env.wait_cycles(1);
      env.fabric.hold = 1;
      stopped_at = -1;
      held = 0;
      while (held < 40) begin
        env.wait_cycles(1);
        if (vif.up.status.stopped && stopped_at < 0) stopped_at = env.now;
        if (vif.up.status.stopped && vif.edge_strobe != '0) begin
          blh_slice_log::error("pulse at the partition while the slice reports stopped");
        end
        if (stopped_at >= 0) held++;
        if (env.now > hold_at + 400) break;
      end
      if (stopped_at < 0) begin
        blh_slice_log::error("the slice never reported stopped while held");
      end else begin
        if (int'(stopped_at - hold_at) > int'(worst_stop)) worst_stop = stopped_at - hold_at;
        if (stopped_at - hold_at > stop_bound) begin
          blh_slice_log::error(
              $sformatf("stopped %0d cycles after hold, bound %0d", stopped_at - hold_at, stop_bound
              ));
        end
      end
      env.fabric.hold = 0;
      env.wait_done(20000, seen);
      vif.cfg_active = 1'b0;
      env.monitor.stop();
      if (seen) begin
        env.check_single_done();
        env.monitor.check_complete(env.fabric.dones[0], env.fabric.records,
                                   env.fabric.ate_out_words);
      end
      env.wait_released(5000);
      env.check_counters();
    end
    blh_slice_log::info(
        $sformatf(
        "hold_boundary: worst hold to stopped %0d cycles, bound %0d", worst_stop, stop_bound));
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 4;
    env.fabric.credit_delay_min  = 1;
    env.fabric.credit_delay_max  = 6;
    env.fabric.snap_gap_percent  = 30;
  endtask

  // Three intervals of two patterns; intervals 0 and 1 fail so each compare leaves a record
  function blh_slice_run make_hold_run(string name);
    blh_slice_run run;
    run = env.new_run(name, 3, 2, 4);
    run.random_table(3, 2, 2);
    run.golden_flip = 16'b011;
    run.compute();
    return run;
  endfunction

  // A run started with its hold already set, as the scheduler starts a run
  // held during its snapshot. It must report stopped before its first shift,
  // stay still while held, and finish as the model says once released.
  task hold_at_start();
    blh_slice_run run;
    longint stopped_at;
    int unsigned shifts_at_stop;
    bit seen;

    // Start with the hold set
    run = make_hold_run("hold_at_start");
    env.fabric.hold = 1;
    env.start_run(run, 0, 0);
    stopped_at = -1;
    for (int unsigned cycle = 0; cycle < 4000 && stopped_at < 0; cycle++) begin
      env.wait_cycles(1);
      if (vif.up.status.stopped) stopped_at = env.now;
    end
    shifts_at_stop = env.monitor.shifts;
    if (stopped_at < 0) begin
      blh_slice_log::error("a run started held never reported stopped");
    end else begin
      blh_slice_log::info($sformatf("held run reported stopped %0d cycles after the start",
                                    stopped_at - env.fabric.start_cycle));
    end
    if (shifts_at_stop != 0) begin
      blh_slice_log::error($sformatf("%0d shifts before the held run reported stopped",
                                     shifts_at_stop));
    end

    // Check that no shift or capture reaches the partition while held. Mission
    // clock edges may still come until the scan entry stops the clocks.
    repeat (300) begin
      env.wait_cycles(1);
      if (!vif.up.status.stopped) blh_slice_log::error("held run left stopped");
      if (vif.shift_pulse || vif.capture_edge) begin
        blh_slice_log::error("shift or capture at the partition while held");
      end
    end
    if (env.monitor.shifts != shifts_at_stop) blh_slice_log::error("held run shifted");
    if (env.monitor.windows != 0) blh_slice_log::error("held run opened a capture window");
    if (env.fabric.dones.size() != 0) blh_slice_log::error("held run ended while held");

    // Release and compare the whole run with the model
    env.fabric.hold = 0;
    env.wait_done(20000, seen);
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    if (!seen) begin
      blh_slice_log::error("released run did not finish");
    end else begin
      env.check_single_done();
      env.monitor.check_complete(env.fabric.dones[0], env.fabric.records,
                                 env.fabric.ate_out_words);
    end
    env.wait_released(5000);
    env.check_counters();
  endtask
  // ---------------------------------------------------------------------------
  // Scan-enable pipeline in the partition
  // ---------------------------------------------------------------------------

  // Check the last exit at the scan cells against the wait its depth needs.
  // A normal exit, or an abort that finds scan_en high, raises reset_req exactly
  // depth + 1 cycles after the fall. Elsewhere that is only the earliest cycle.
  function void check_exit(string name, int unsigned depth, bit exact);
    blh_slice_monitor monitor;
    monitor = env.monitor;
    if (monitor.reset_rise < 0) begin
      blh_slice_log::error($sformatf("%s: reset_req never rose", name));
      return;
    end
    if (monitor.cells_before_reset) begin
      blh_slice_log::error($sformatf("%s: scan cells saw scan_en 1 as reset_req rose", name));
    end
    if (exact && monitor.exit_gap != longint'(depth + 1)) begin
      blh_slice_log::error($sformatf(
                           "%s: reset_req rose %0d cycles after scan_en fell, depth %0d needs exactly %0d",
                           name,
                           monitor.exit_gap,
                           depth,
                           depth + 1
                           ));
    end else if (monitor.exit_gap >= 0 && monitor.exit_gap < longint'(depth + 1)) begin
      blh_slice_log::error($sformatf(
                           "%s: reset_req rose %0d cycles after scan_en fell, depth %0d needs %0d",
                           name,
                           monitor.exit_gap,
                           depth,
                           depth + 1
                           ));
    end
    blh_slice_log::info($sformatf(
                        "%s: reset_req %0d cycles after scan_en fell at the port (depth %0d)",
                        name,
                        monitor.exit_gap,
                        depth
                        ));
  endfunction

  task depth_bist();
    for (int unsigned depth = 0; depth <= 3; depth++) begin
      blh_slice_run run;

      // Run several intervals with random timing
      run = env.new_run($sformatf("depth_%0d_bist", depth), 3, 1, 6);
      run.random_table(3, 1, 4);
      random_timing(run.cfg);
      run.cfg.se_depth = depth;
      run.compute();
      env.run_and_check(run);
      check_exit(run.name, depth, 1);

      // Mix the ratios, with exact pulse spacing
      run = env.new_run($sformatf("depth_%0d_ratios", depth), 1, 3, 5);
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) run.cfg.ratio_code[d] = (d + depth) % 3;
      random_timing(run.cfg);
      run.cfg.divider  = legal_divider(run.cfg);
      run.cfg.se_depth = depth;
      run.compute();
      env.run_and_check(run, 1, 40000);
      check_exit(run.name, depth, 1);

      // Shift at divider 1 with no dead time, so the port leads the last shift
      run = env.new_run($sformatf("depth_%0d_tight", depth), 1, 3, 6);
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        run.cfg.pulses[d]  = 1;
        run.cfg.stagger[d] = 0;
      end
      run.cfg.dead_pre  = 0;
      run.cfg.dead_post = 0;
      run.cfg.divider   = 1;
      run.cfg.se_depth  = depth;
      run.compute();
      env.run_and_check(run, 1, 40000);
      check_exit(run.name, depth, 1);

      // Fail an interval and rerun it
      run = env.new_run($sformatf("depth_%0d_rerun", depth), 2, 2, 4);
      run.cfg.diag_en = 1;
      run.golden_flip = 16'b10;
      run.cfg.se_depth = depth;
      run.compute();
      env.run_and_check(run);
      check_exit(run.name, depth, 1);
    end
  endtask

  task depth_overhead();
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    for (int unsigned depth = 0; depth <= 3; depth++) begin
      blh_slice_run run;
      run = env.new_run($sformatf("overhead_depth_%0d", depth), 2, 4, 8);
      for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
        run.cfg.ratio_code[d] = 0;
        run.cfg.pulses[d] = 2;
        run.cfg.stagger[d] = d;
      end
      run.cfg.dead_pre  = 1;
      run.cfg.dead_post = 1;
      run.cfg.divider   = 2;
      run.cfg.se_depth  = depth;
      run.compute();
      env.overhead_worst   = -1000;
      env.overhead_samples = 0;
      env.run_and_check(run, 1);
      $display(
          "OVERHEAD %s build depth %0d: worst %0d cycles per pattern at the scan cells over %0d patterns, spec formula %0d, limit 8",
          build_name(), depth, env.overhead_worst, env.overhead_samples, run.model.overhead());
      if (env.overhead_samples == 0) blh_slice_log::error("no pattern overhead was measured");
      if (env.overhead_worst > 8) blh_slice_log::error("per-pattern overhead above 8 cycles");
      if (env.overhead_worst != run.model.overhead()) begin
        blh_slice_log::error("per-pattern overhead differs from the capture timing formula");
      end
      check_exit(run.name, depth, 1);
    end
    env.fabric.table_latency_max = 4;
  endtask

  // Launch and dead-time aborts find scan_en already low for the capture
  // window, so only the lower bound applies to their exit
  task depth_abort();
    blh_slice_point_e points[$];
    points = '{AT_SCAN_ENTRY, AT_SHIFT, AT_LAUNCH, AT_DEAD_PRE, AT_FLUSH};
    for (int unsigned depth = 0; depth <= 3; depth++) begin
      point_se_depth = depth;
      abort_worst = 0;
      abort_worst_point = "";
      foreach (points[i]) begin
        abort_at(points[i], 0, 0);
        check_exit($sformatf("abort_%s at depth %0d", points[i].name(), depth), depth,
                   !(points[i] inside {AT_LAUNCH, AT_DEAD_PRE}));
      end
      $display("ABORT %s build depth %0d: worst %0d cycles to clamp and reset_req (%s), bound %0d",
               build_name(), depth, abort_worst, abort_worst_point, abort_bound);
    end
    point_se_depth = 0;
  endtask

  task depth_warm_reset();
    blh_slice_point_e points[$];
    points = '{AT_SHIFT, AT_LAUNCH, AT_DEAD_PRE};
    point_se_depth = 3;
    foreach (points[i]) begin
      warm_reset_at(points[i], 0);
      check_exit($sformatf("recovery from %s at depth 3", points[i].name()), 3, 0);
    end
    warm_reset_abort();

    // Recovery waits as for depth 3 whatever depth the run had
    point_se_depth = 1;
    warm_reset_at(AT_SHIFT, 0);
    check_exit("recovery from AT_SHIFT at depth 1", 3, 0);
    point_se_depth = 0;
  endtask

  // Abort a recovery that starts in mid-shift at depth 3
  task warm_reset_abort();
    blh_slice_run run;
    bit reached;
    bit seen;
    string name;
    name = "warm_reset_abort_in_recovery";
    blh_slice_log::context_name = name;
    env.fabric.clear_observations();
    start_point_run(AT_SHIFT, name, run);
    wait_point(AT_SHIFT, 0, run, reached);
    if (!reached) begin
      restore_defaults();
      env.wait_released(5000);
      return;
    end
    env.fabric.dones.delete();
    apply_warm_reset(4);

    // Abort in the first cycles of the recovery
    env.fabric.abort_request = 1;
    env.wait_done(5000, seen);
    if (seen) begin
      blh_slice_log::info($sformatf("%s: done %s", name, env.fabric.dones[0].result.name()));
      if (!(env.fabric.dones[0].result inside {RESULT_RECOVERED, RESULT_ABORTED})) begin
        blh_slice_log::error($sformatf(
                             "abort in recovery ended with %s", env.fabric.dones[0].result.name()));
      end
    end
    check_exit(name, 3, 0);
    restore_defaults();
    env.wait_released(5000);
    env.wait_cycles(4);
    env.check_counters();
  endtask

  // Power-on reset in mid-shift. The slice's rst_n is the internal warm reset,
  // which the top level's reset controller also asserts for por_n, so both
  // fall here. The partition is reset with por_n, so its scan cells see 0
  // while every domain clock runs.
  task depth_por();
    blh_slice_run run;
    bit reached;
    string name;
    name = "depth_por_mid_shift";
    point_se_depth = 3;
    env.fabric.clear_observations();
    start_point_run(AT_SHIFT, name, run);
    wait_point(AT_SHIFT, 0, run, reached);
    if (reached) begin
      int unsigned strobes;
      env.check_counters();
      vif.cfg_stop = 1'b1;
      env.monitor.stop();
      vif.por_n = 1'b0;
      vif.rst_n = 1'b0;
      vif.guard_freeze = 1'b1;
      strobes = 0;
      for (int unsigned i = 0; i < 8; i++) begin
        env.wait_cycles(1);
        if (vif.cell_scan_en) begin
          blh_slice_log::error($sformatf("scan cells see scan_en 1 in cycle %0d of por_n", i));
        end
        if (env.monitor.port_ctrl() != PART_CTRL_MISSION) begin
          blh_slice_log::error(
              $sformatf(
              "ports %p in cycle %0d of por_n, not mission values", env.monitor.port_ctrl(), i));
        end
        if (vif.edge_strobe != '0) strobes++;
      end
      env.release_power_on();
      blh_slice_log::info($sformatf("%s: %0d cycles of por_n with domain edges", name, strobes));
      if (strobes == 0) blh_slice_log::error("no domain took an edge during por_n");
      env.wait_cycles(20);
      if (env.fabric.dones.size() != 0) blh_slice_log::error("done after a power-on reset");
    end
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();

    // Run again at depth 3 after the power-on reset
    run = env.new_run("depth_por_next_run", 2, 2, 4);
    run.cfg.se_depth = 3;
    run.compute();
    env.run_and_check(run);
    check_exit(run.name, 3, 1);
    point_se_depth = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Abort inside the enable windows of ratioed domains
  // ---------------------------------------------------------------------------

  // An open window must still end at its domain edge, which the clock-gate
  // model checks while the clamp is high
  task abort_windows();
    for (int unsigned offset = 0; offset < 12; offset++) abort_in_window(offset);
  endtask

  task abort_in_window(int unsigned offset);
    blh_slice_run run;
    bit seen;
    int unsigned count;
    run = env.new_run($sformatf("abort_window_%0d", offset), 2, 2, 4);
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      run.cfg.ratio_code[d] = (d % 2 == 0) ? 2 : 1;
      run.cfg.pulses[d] = 4;
    end
    run.cfg.divider = 4;
    run.compute();
    env.start_run(run);

    // Wait for the first capture pulse, then the offset
    count = 0;
    while (env.monitor.captures < 1 && env.fabric.dones.size() == 0 && count < 20000) begin
      env.wait_cycles(1);
      count++;
    end
    if (env.monitor.captures < 1) blh_slice_log::error("no capture pulse before the abort");
    env.wait_cycles(offset);

    // Abort and check the outcome
    env.fabric.abort_request = 1;
    env.wait_cycles(1);
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.monitor.watch_abort(env.fabric.abort_cycle, 1);
    env.wait_done(20000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_ABORTED) begin
      blh_slice_log::error($sformatf(
                           "result %s after an abort in a window, expected ABORTED",
                           env.fabric.dones[0].result.name()
                           ));
    end
    if (env.monitor.abort_reached < 0) begin
      blh_slice_log::error("the partition never reached a safe state after the abort");
    end
    blh_slice_log::info($sformatf("%s: abort %0d cycles after the first capture pulse", run.name,
                                  offset));
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();
  endtask

  `include "blh_slice_tests_abort.svh"
  `include "blh_slice_tests_entry.svh"
  `include "blh_slice_tests_recovery.svh"
  `include "blh_slice_tests_rerun.svh"
  `include "blh_slice_tests_log.svh"
  `include "blh_slice_tests_ate.svh"
endclass
