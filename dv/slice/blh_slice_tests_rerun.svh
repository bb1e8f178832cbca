// Slice tests of the diagnosis rerun limit, included in blh_slice_tests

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
