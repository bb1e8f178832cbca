// Further slice tests

class blh_slice_mutant_tests extends blh_slice_tests;

  function new(blh_slice_env env);
    super.new(env);
  endfunction

  // Run a test by name, falling back to the base tests
  task run(string name, output bit known);
    known = 1;
    case (name)
      "tp_en_entry": tp_en_entry();
      "recovery_status": recovery_status();
      "rerun_limit": rerun_limit_zero();
      "rerun_limit_full": rerun_limit_full();
      "ate_mask_ahead": ate_mask_ahead();
      default: super.run(name, known);
    endcase
  endtask

  // Wait for the done of a started run and compare it with the model
  task finish_and_check(blh_slice_run run, int unsigned limit = 200000);
    bit seen;
    env.wait_done(limit, seen);
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    if (seen) begin
      env.check_single_done();
      env.monitor.check_complete(env.fabric.dones[0], env.fabric.records, env.fabric.ate_out_words);
      if (env.fabric.record_dropped_cycles != 0) blh_slice_log::error("record dropped");
    end
    env.wait_released(2000);
    env.check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Test points at scan entry
  // ---------------------------------------------------------------------------

  // From the quiesce request to the first shift the port may show only the
  // mission value 0 and then interval 0's tp_en, which must hold from then on
  task watch_entry_tp_en(blh_slice_run run, output int unsigned cycles_zero,
                         output int unsigned cycles_first);
    bit [7:0] first;
    bit switched;
    int unsigned count;
    int unsigned wrong;
    first = run.entries[0].tp_en;
    switched = 0;
    wrong = 0;
    cycles_zero = 0;
    cycles_first = 0;
    count = 0;
    while (env.monitor.shifts == 0 && env.fabric.dones.size() == 0 && count < 20000) begin
      if (vif.tp_en == first && (first != 0 || env.monitor.scan_rise >= 0)) begin
        switched = 1;
        cycles_first++;
      end else if (vif.tp_en == '0 && !switched) begin
        cycles_zero++;
      end else begin
        wrong++;
        if (wrong <= 4) begin
          blh_slice_log::error($sformatf(
                               "tp_en %h before the first shift, only 00 and then interval 0's %h are allowed",
                               vif.tp_en,
                               first
                               ));
        end
      end
      env.wait_cycles(1);
      count++;
    end
    if (env.monitor.shifts == 0) blh_slice_log::error("no shift pulse after the scan entry");
    else if (vif.tp_en != first) begin
      blh_slice_log::error(
          $sformatf("tp_en %h at the first shift pulse, interval 0 has %h", vif.tp_en, first));
    end
  endtask

  task tp_en_entry();
    bit [7:0] last_values[3] = '{8'hA5, 8'h5A, 8'hC3};
    bit [7:0] first_values[3] = '{8'h3C, 8'h00, 8'h81};
    int unsigned latencies[3] = '{1, 60, 200};

    // Start each run while the previous one's last tp_en differs from its first
    foreach (first_values[i]) begin
      blh_slice_run run;
      int unsigned  cycles_zero;
      int unsigned  cycles_first;
      run = env.new_run($sformatf("tp_en_entry_%0d", i), 3, 2, 4);
      run.entries[0].tp_en = first_values[i];
      run.entries[1].tp_en = first_values[i] ^ 8'hFF;
      run.entries[2].tp_en = last_values[i];
      run.compute();
      env.fabric.table_latency_min = latencies[i];
      env.fabric.table_latency_max = latencies[i];
      env.start_run(run);
      watch_entry_tp_en(run, cycles_zero, cycles_first);
      blh_slice_log::info($sformatf(
                          "%s: table latency %0d, tp_en 00 for %0d cycles, then %h for %0d cycles before the first shift",
                          run.name,
                          latencies[i],
                          cycles_zero,
                          first_values[i],
                          cycles_first
                          ));
      finish_and_check(run);
    end
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 4;
  endtask

  // ---------------------------------------------------------------------------
  // Status of a recovering slice
  // ---------------------------------------------------------------------------

  // After a warm reset in mid-run, the slice must report guarded or
  // recovering in every cycle until the recovery has released the partition,
  // and never faulted
  task recovery_status();
    blh_slice_point_e points[$];
    points = '{AT_SHIFT, AT_FLUSH, AT_RESET_WAIT};
    foreach (points[i]) recovery_status_at(points[i]);
  endtask

  task recovery_status_at(blh_slice_point_e point);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    bit reached;
    bit seen;
    string name;
    int unsigned guarded_cycles;
    int unsigned recovering_cycles;
    int unsigned gaps;
    int unsigned faulted_cycles;
    int unsigned count;
    name = $sformatf("recovery_status_%s", point.name());
    blh_slice_log::context_name = name;
    env.fabric.clear_observations();
    start_point_run(point, name, run);
    wait_point(point, 0, run, reached);
    if (!reached) begin
      restore_defaults();
      env.wait_released(5000);
      return;
    end
    env.fabric.dones.delete();

    // Freeze and reset, keeping the clock-gate checks off while frozen
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b1;
    vif.knobs = knobs;
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.monitor.quiesce_fall = -1;
    env.fabric.warm_reset(4);
    env.wait_cycles(1);
    while (vif.rst_n) env.wait_cycles(1);
    while (!vif.rst_n) env.wait_cycles(1);

    // Watch the status from the release to the fall of quiesce_req
    guarded_cycles = 0;
    recovering_cycles = 0;
    gaps = 0;
    faulted_cycles = 0;
    count = 0;
    while (vif.rst_n && env.monitor.quiesce_fall < 0 && count < 5000) begin
      if (vif.up.status.guarded) guarded_cycles++;
      if (vif.up.status.recovering) recovering_cycles++;
      if (!vif.up.status.guarded && !vif.up.status.recovering) begin
        gaps++;
        if (gaps <= 4) begin
          blh_slice_log::error($sformatf(
                               "slice reports neither guarded nor recovering while quiesce_req is still high (reset_req %b, clamp %b)",
                               vif.reset_req,
                               vif.clamp
                               ));
        end
      end
      if (vif.up.status.faulted) faulted_cycles++;
      if (!env.fabric.warm_reset_busy()) begin
        knobs = vif.knobs;
        knobs.cg_check_off = 1'b0;
        vif.knobs = knobs;
      end
      env.wait_cycles(1);
      count++;
    end
    if (env.monitor.quiesce_fall < 0) blh_slice_log::error("recovery never dropped quiesce_req");
    if (recovering_cycles == 0) blh_slice_log::error("status recovering never set");
    if (faulted_cycles != 0) begin
      blh_slice_log::error($sformatf(
                           "slice reports faulted for %0d cycles of a recovery", faulted_cycles));
    end
    blh_slice_log::info($sformatf(
                        "%s: guarded %0d and recovering %0d of %0d cycles until quiesce_req fell",
                        name,
                        guarded_cycles,
                        recovering_cycles,
                        count
                        ));

    // Check the end of the recovery and that the status clears after it
    env.wait_done(5000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
      blh_slice_log::error(
          $sformatf("recovery ended with %s, expected RECOVERED", env.fabric.dones[0].result.name()
          ));
    end
    restore_defaults();
    env.wait_released(5000);
    env.wait_cycles(FABRIC_ROUND_TRIP);
    if (vif.up.status.guarded || vif.up.status.recovering || vif.up.status.faulted) begin
      blh_slice_log::error($sformatf(
                           "status guarded %b recovering %b faulted %b after the recovery ended",
                           vif.up.status.guarded,
                           vif.up.status.recovering,
                           vif.up.status.faulted
                           ));
    end
    env.check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Rerun time limit at both ends of its range
  // ---------------------------------------------------------------------------

  // Check the end of a run whose rerun reached its limit
  function void check_overflow_done(blh_slice_run run, int unsigned normal_shifts);
    blh_slice_done_t done;
    done = env.fabric.dones[0];
    blh_slice_log::info($sformatf(
                        "%s: result %s, bitmap %h, diag overflow %b, %0d shifts, %0d in the normal pass",
                        run.name,
                        done.result.name(),
                        done.fail_bitmap,
                        done.diag_overflow,
                        env.monitor.shifts,
                        normal_shifts
                        ));
    if (done.result != RESULT_FAIL) begin
      blh_slice_log::error($sformatf("result %s, expected FAIL", done.result.name()));
    end
    if (done.fail_bitmap != run.model.fail_bitmap) begin
      blh_slice_log::error(
          $sformatf(
          "failing-interval bitmap %h, expected %h", done.fail_bitmap, run.model.fail_bitmap));
    end
    if (!done.diag_overflow) blh_slice_log::error("diag overflow not set");
    if (env.monitor.records_prefix_check(env.fabric.records) != 0) begin
      blh_slice_log::error("records of the run differ from the model");
    end
  endfunction

  // Count the shift pulses of the normal pass and the interval records
  static function void normal_pass_counts(blh_slice_run run, output int unsigned shifts,
                                          output int unsigned interval_records);
    shifts = 0;
    foreach (run.model.shifts[i]) begin
      if (run.model.shifts[i].pass inside {PASS_NORMAL, PASS_FLUSH}) shifts++;
    end
    interval_records = 0;
    foreach (run.model.records[i]) if (run.model.records[i].kind == 0) interval_records++;
  endfunction

  // With a limit of 0 a rerun ends in the cycle of its grant, so it never
  // shifts. The run keeps its result and bitmap and reports diag overflow.
  task rerun_limit_zero();
    blh_slice_run run;
    int unsigned normal_shifts;
    int unsigned interval_records;
    bit seen;
    run = env.new_run("rerun_limit_zero", 3, 2, 5);
    run.cfg.diag_en = 1;
    run.golden_flip = 16'b101;
    run.compute();
    normal_pass_counts(run, normal_shifts, interval_records);

    // Let the rerun's table entry arrive well before its grant
    vif.glb_cfg.rerun_limit = '0;
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    env.fabric.grant_delay_min = 30;
    env.fabric.grant_delay_max = 30;
    env.start_run(run);
    env.wait_done(200000, seen);
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    if (seen) begin
      env.check_single_done();
      check_overflow_done(run, normal_shifts);
      if (env.monitor.shifts != normal_shifts) begin
        blh_slice_log::error($sformatf(
                             "%0d shift pulses, the normal pass has %0d and the rerun must not shift",
                             env.monitor.shifts,
                             normal_shifts
                             ));
      end
      if (env.fabric.records.size() != interval_records) begin
        blh_slice_log::error($sformatf(
                             "%0d records, the normal pass gives %0d and the rerun none",
                             env.fabric.records.size(),
                             interval_records
                             ));
      end
    end
    env.wait_released(2000);
    env.check_counters();
    vif.glb_cfg.rerun_limit = 24'hFF_FFFF;
    env.fabric.table_latency_max = 4;
    env.fabric.grant_delay_min = 2;
    env.fabric.grant_delay_max = 10;
  endtask

  // The largest limit, FFFFFFh cycles, must still end a rerun that stalls
  // for ever on the fail log. The done may follow the limit by at most the
  // exit, for which OVERFLOW_EXIT cycles are allowed.
  localparam longint FULL_LIMIT = 64'hFF_FFFF;
  localparam longint OVERFLOW_EXIT = 200;

  task rerun_limit_full();
    blh_slice_run run;
    int unsigned normal_shifts;
    int unsigned interval_records;
    longint grant_cycle;
    longint span;
    bit stalled;
    bit seen;
    run = env.new_run("rerun_limit_full", 1, 3, 4);
    run.cfg.diag_en = 1;
    run.golden_flip = 16'b1;
    run.compute();
    normal_pass_counts(run, normal_shifts, interval_records);
    vif.glb_cfg.rerun_limit = 24'(FULL_LIMIT);
    env.cycle_limit = env.now + FULL_LIMIT + 1_000_000;
    env.start_run(run);

    // Withhold every record credit from the rerun request on, so the rerun
    // stalls at its second pattern record
    grant_cycle = -1;
    stalled = 0;
    while (grant_cycle < 0 && env.fabric.dones.size() == 0 && env.now < env.cycle_limit) begin
      if (vif.up.status.rerun_req && !stalled) begin
        env.fabric.credit_delay_min = 2 * FULL_LIMIT;
        env.fabric.credit_delay_max = 2 * FULL_LIMIT;
        stalled = 1;
      end
      if (vif.down.ctrl.rerun_grant) grant_cycle = env.now;
      env.wait_cycles(1);
    end
    if (grant_cycle < 0) begin
      blh_slice_log::error("the rerun was never granted");
    end else begin
      blh_slice_log::info(
          $sformatf(
          "%s: rerun granted in cycle %0d, limit %0d cycles", run.name, grant_cycle, FULL_LIMIT));
      env.wait_done(FULL_LIMIT + OVERFLOW_EXIT, seen);
      vif.cfg_active = 1'b0;
      env.monitor.stop();
      if (seen) begin
        span = env.fabric.done_cycles[0] - grant_cycle;
        blh_slice_log::info($sformatf("%s: done %0d cycles after the grant", run.name, span));
        if (span < FULL_LIMIT) begin
          blh_slice_log::error($sformatf(
                               "stalled rerun ended %0d cycles after its grant, before the limit of %0d",
                               span,
                               FULL_LIMIT
                               ));
        end
        env.check_single_done();
        check_overflow_done(run, normal_shifts);
        if (env.fabric.records.size() <= interval_records) begin
          blh_slice_log::error("no pattern record of the rerun arrived before the stall");
        end
      end
    end

    // Return the withheld credits and restore the defaults
    foreach (env.fabric.credit_due[i]) env.fabric.credit_due[i] = env.now + 1;
    env.fabric.credit_delay_min = 1;
    env.fabric.credit_delay_max = 6;
    env.wait_released(2000);
    env.check_counters();
    vif.glb_cfg.rerun_limit = 24'hFF_FFFF;
  endtask
  // ---------------------------------------------------------------------------
  // ATE mask words that arrive before the previous mask is in use
  // ---------------------------------------------------------------------------

  // At divider 1 with loads of 4 to 6 shifts and a full input stream, the
  // next unload's mask words are waiting before the compactor has taken the
  // current mask, which must not be overwritten
  task ate_mask_ahead();
    for (int unsigned length = 4; length <= 6; length++) begin
      for (int unsigned init = 0; init <= 2; init++) begin
        blh_slice_run run;
        run = env.new_run($sformatf("ate_mask_ahead_%0d_init_%0d", length, init), 1, 4, length);
        run.cfg.ate_mode = 1;
        run.cfg.ate_count_code = 0;
        run.cfg.ate_base = 0;
        run.cfg.ate_init_cycles = init;
        run.cfg.divider = 1;
        random_timing(run.cfg);
        run.compute();
        env.fabric.ate_in_percent = 100;
        env.run_and_check(run, 0, 100000);
      end
    end
    env.fabric.ate_in_percent = 80;
  endtask
endclass
