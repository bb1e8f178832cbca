// Slice tests of a full fail log, included in blh_slice_tests

  // ---------------------------------------------------------------------------
  // Exit of a rerun stopped at its limit, and of a stall drop, with a full log
  // ---------------------------------------------------------------------------

  // Fail one interval of two patterns with the log full. With diagnosis the
  // normal pass drops its record at the stall limit, the rerun's record waits
  // for the log, and the rerun ends at its limit. Without it the run ends
  // after the drop. Either way reset_req rises depth + 1 cycles after scan_en
  // falls.
  task full_log_exit(int unsigned depth, bit diag);
    blh_slice_run run;
    string kind;
    bit seen;
    kind = diag ? "rerun_limit_exit" : "stall_drop_exit";
    run  = env.new_run($sformatf("%s_depth_%0d", kind, depth), 1, 2, 2);
    run.cfg.divider = 1;
    run.cfg.se_depth = depth;
    run.cfg.diag_en = diag;
    run.golden_flip = 16'b1;
    run.compute();

    env.fabric.log_full = 1;
    vif.glb_cfg.log_stall_limit = 16'd10;
    vif.glb_cfg.rerun_limit = 24'd200;
    env.start_run(run);
    env.wait_done(20000, seen);
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    if (seen) begin
      blh_slice_done_t done;
      env.check_single_done();
      done = env.fabric.dones[0];
      blh_slice_log::info($sformatf(
                          "%s: result %s, bitmap %h, diag overflow %b, %0d drops, %0d discards",
                          run.name,
                          done.result.name(),
                          done.fail_bitmap,
                          done.diag_overflow,
                          env.fabric.held_drops,
                          env.fabric.held_discards
                          ));
      if (done.result != RESULT_FAIL) begin
        blh_slice_log::error($sformatf("result %s, expected FAIL", done.result.name()));
      end
      if (done.fail_bitmap != run.model.fail_bitmap) begin
        blh_slice_log::error(
            $sformatf(
            "failing-interval bitmap %h, expected %h", done.fail_bitmap, run.model.fail_bitmap));
      end
      if (done.diag_overflow != diag) begin
        blh_slice_log::error($sformatf("diag overflow %b, expected %b", done.diag_overflow, diag));
      end
      if (env.fabric.held_drops != 1) begin
        blh_slice_log::error($sformatf(
                             "%0d records dropped, the normal pass drops exactly one",
                             env.fabric.held_drops
                             ));
      end
      if (env.fabric.held_discards != (diag ? 1 : 0)) begin
        blh_slice_log::error(
            $sformatf(
            "%0d held records discarded, expected %0d", env.fabric.held_discards, diag ? 1 : 0));
      end
      if (env.fabric.records.size() != 0) begin
        blh_slice_log::error($sformatf(
                             "%0d records entered the full log", env.fabric.records.size()));
      end
      check_exit(run.name, depth, 1);
    end
    env.wait_released(2000);
    env.fabric.release_log(env.now);
    vif.glb_cfg.log_stall_limit = 16'h0100;
    vif.glb_cfg.rerun_limit = 24'hFF_FFFF;
    env.wait_cycles(20);
    env.check_counters();
  endtask

  task rerun_limit_exit();
    for (int unsigned depth = 0; depth <= 3; depth++) full_log_exit(depth, 1);
    for (int unsigned depth = 0; depth <= 3; depth++) full_log_exit(depth, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Record stall limit with ratioed domains
  // ---------------------------------------------------------------------------

  // Fail interval 0 with the log full and let interval 1's loads meet the
  // held record. One load is held for the record, the record is dropped once
  // the load has been held for the limit, and the load then starts at the
  // first cycle at or after that which ends at an edge of every domain. Every
  // cycle of the hold counts, whatever the ratio. A limit of 0 holds no
  // load. A 1:4 domain needs divider 4, the others run at divider 2.
  task log_stall_case(int unsigned ratio_code, int unsigned limit);
    blh_slice_run run;
    int unsigned ratio;
    int delays[$];
    int held_delay;
    int unsigned held_loads;
    int expected;
    longint waited;
    ratio = 1 << ratio_code;
    run = env.new_run($sformatf("log_stall_1_%0d_limit_%0d", ratio, limit), 2, 1, 4);
    run.entries[1].patterns = 8;
    run.cfg.ratio_code[NUM_DOMAINS-1] = ratio_code;
    run.cfg.divider = (ratio > 2) ? ratio : 2;
    run.golden_flip = 16'b01;
    run.compute();

    env.fabric.log_full = 1;
    vif.glb_cfg.log_stall_limit = 16'(limit);
    env.start_run(run);

    // Note how late each load after a capture window starts against the
    // capture timing
    waited = 0;
    while (env.fabric.dones.size() == 0 && waited < 40000) begin
      if (vif.overhead_valid) delays.push_back(vif.overhead - vif.expected_overhead);
      env.wait_cycles(1);
      waited++;
    end
    vif.cfg_active = 1'b0;
    env.monitor.stop();
    if (env.fabric.dones.size() == 0) begin
      blh_slice_log::error($sformatf("%s: no done within %0d cycles", run.name, waited));
    end else begin
      blh_slice_done_t done;
      env.check_single_done();
      done = env.fabric.dones[0];
      held_delay = 0;
      held_loads = 0;
      foreach (delays[i]) begin
        if (delays[i] != 0) begin
          held_loads++;
          held_delay = delays[i];
        end
      end

      // Hold for the limit, then wait for the next edge common to every domain
      expected = ((int'(limit) + int'(ratio) - 1) / int'(ratio)) * int'(ratio);
      blh_slice_log::info($sformatf(
                          "%s: %0d loads after a window, %0d held, held %0d cycles, expected %0d, %0d drops",
                          run.name,
                          delays.size(),
                          held_loads,
                          held_delay,
                          expected,
                          env.fabric.held_drops
                          ));
      if (held_loads != ((expected > 0) ? 1 : 0)) begin
        blh_slice_log::error($sformatf(
                             "%0d loads held, limit %0d with a 1:%0d domain holds %0d",
                             held_loads,
                             limit,
                             ratio,
                             (expected > 0) ? 1 : 0
                             ));
      end else if (held_delay != expected) begin
        blh_slice_log::error($sformatf(
                             "load held %0d cycles for the record, limit %0d with a 1:%0d domain gives %0d",
                             held_delay,
                             limit,
                             ratio,
                             expected
                             ));
      end
      if (env.fabric.held_drops != 1) begin
        blh_slice_log::error($sformatf("%0d records dropped, expected 1", env.fabric.held_drops));
      end
      if (env.fabric.records.size() != 0) begin
        blh_slice_log::error($sformatf(
                             "%0d records entered the full log", env.fabric.records.size()));
      end
      if (done.result != RESULT_FAIL || done.fail_bitmap != run.model.fail_bitmap) begin
        blh_slice_log::error($sformatf(
                             "result %s bitmap %h, expected FAIL with %h",
                             done.result.name(),
                             done.fail_bitmap,
                             run.model.fail_bitmap
                             ));
      end
      if (env.monitor.shift_index != run.model.shifts.size()) begin
        blh_slice_log::error(
            $sformatf(
            "%0d shift pulses, expected %0d", env.monitor.shift_index, run.model.shifts.size()));
      end
    end
    env.wait_released(2000);
    env.fabric.release_log(env.now);
    vif.glb_cfg.log_stall_limit = 16'h0100;
    env.wait_cycles(20);
    env.check_counters();
  endtask

  task log_stall_ratio();
    int unsigned limits[$] = '{139, 0, 1, 2, 40, 141};
    env.fabric.table_latency_min = 1;
    env.fabric.table_latency_max = 1;
    foreach (limits[i]) begin
      log_stall_case(0, limits[i]);
      log_stall_case(1, limits[i]);
      log_stall_case(2, limits[i]);
    end
    env.fabric.table_latency_max = 4;
  endtask
