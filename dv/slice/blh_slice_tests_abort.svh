// Slice tests of aborts outside a run, included in blh_slice_tests

  // ---------------------------------------------------------------------------
  // Aborts that the scheduler never forwards
  // ---------------------------------------------------------------------------

  // An abort in the first cycles after a warm reset, with nothing running,
  // and an abort to a faulted partition. Neither may give a done or move a
  // port, and the faulted partition still recovers with RECOVERED.
  task abort_start_faulted();
    blh_tb_part_knobs_t knobs;
    bit seen;

    for (int unsigned offset = 0; offset <= 8; offset++) begin
      blh_slice_log::context_name = $sformatf("abort_after_reset_%0d", offset);
      env.fabric.clear_observations();
      env.fabric.dones.delete();
      knobs = vif.knobs;
      knobs.cg_check_off = 1'b1;
      vif.knobs = knobs;
      vif.cfg_stop = 1'b1;
      env.monitor.stop();

      // Abort offset cycles after rst_n rises
      env.fabric.warm_reset(4);
      while (vif.rst_n) env.wait_cycles(1);
      while (!vif.rst_n) env.wait_cycles(1);
      env.wait_cycles(offset);
      env.fabric.abort_request = 1;
      while (env.fabric.warm_reset_busy()) env.wait_cycles(1);
      env.wait_cycles(2);
      knobs = vif.knobs;
      knobs.cg_check_off = 1'b0;
      vif.knobs = knobs;
      env.wait_cycles(300);
      if (env.fabric.dones.size() != 0) begin
        blh_slice_log::error($sformatf("done %s after an abort with nothing running",
                                       env.fabric.dones[0].result.name()));
      end
      if (vif.clamp || vif.quiesce_req || vif.reset_req || vif.scan_en) begin
        blh_slice_log::error("partition left mission mode after an abort with nothing running");
      end
      restore_defaults();
      env.check_counters();
    end

    // Fault the partition with a reset_done that never rises
    fault_by_reset_timeout("abort_faulted", seen);
    env.fabric.dones.delete();

    // Abort while faulted
    env.wait_cycles(20);
    env.fabric.abort_request = 1;
    env.wait_cycles(200);
    if (!vif.up.status.faulted) blh_slice_log::error("faulted flag lost after an abort");
    if (!(vif.clamp && vif.quiesce_req && vif.reset_req)) begin
      blh_slice_log::error("a faulted partition's outputs moved after an abort");
    end
    if (env.fabric.dones.size() != 0) blh_slice_log::error("done from a faulted partition");

    // Repair the reset controller and recover
    knobs = vif.knobs;
    knobs.reset.never_rise = 1'b0;
    vif.knobs = knobs;
    env.fabric.recover_request = 1;
    env.wait_done(5000, seen);
    if (seen && env.fabric.dones[0].result != RESULT_RECOVERED) begin
      blh_slice_log::error(
          $sformatf("recover after an abort while faulted ended with %s, expected RECOVERED",
                    env.fabric.dones[0].result.name()));
    end
    vif.glb_cfg.reset_timeout = 16'hFFFF;
    restore_defaults();
    env.wait_released(5000);
    env.check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Aborts during a recovery
  // ---------------------------------------------------------------------------

  // Abort a recovery from mid-shift at points from the release of the warm
  // reset through the exit. The recovery completes with RECOVERED, waits as
  // for depth 3 and raises reset_req within the abort bound.
  task recovery_aborts();
    int unsigned offsets[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12, 16, 24};
    foreach (offsets[i]) recovery_abort_at(offsets[i]);
  endtask

  task recovery_abort_at(int unsigned offset);
    blh_slice_run run;
    blh_tb_part_knobs_t knobs;
    bit reached;
    bit seen;
    longint abort_cycle;
    string name;
    name = $sformatf("recovery_abort_%0d", offset);
    blh_slice_log::context_name = name;
    env.fabric.clear_observations();
    start_point_run(AT_SHIFT, name, run);
    wait_point(AT_SHIFT, 0, run, reached);
    if (!reached) begin
      blh_slice_log::error($sformatf("%s: mid-shift point not reached", name));
      restore_defaults();
      env.wait_released(5000);
      return;
    end
    env.fabric.grant_hold = 0;
    env.fabric.table_hold = 0;
    env.fabric.hold = 0;
    env.fabric.dones.delete();

    // Freeze the partition in mid-shift and reset
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b1;
    vif.knobs = knobs;
    vif.cfg_stop = 1'b1;
    env.monitor.stop();
    env.fabric.warm_reset(4);
    while (vif.rst_n) env.wait_cycles(1);
    while (!vif.rst_n) env.wait_cycles(1);

    // Abort offset cycles after rst_n rises
    env.wait_cycles(offset);
    env.fabric.abort_request = 1;
    env.wait_cycles(1);
    abort_cycle = env.fabric.abort_cycle;
    while (env.fabric.warm_reset_busy()) env.wait_cycles(1);
    env.wait_cycles(2);
    knobs = vif.knobs;
    knobs.cg_check_off = 1'b0;
    vif.knobs = knobs;

    // Check the result and the exit
    env.wait_done(5000, seen);
    if (!seen) begin
      blh_slice_log::error($sformatf("%s: no done after the recovery", name));
    end else if (env.fabric.dones[0].result != RESULT_RECOVERED) begin
      blh_slice_log::error($sformatf("%s: recovery ended with %s, expected RECOVERED", name,
                                     env.fabric.dones[0].result.name()));
    end
    if (env.monitor.reset_rise >= 0 && env.monitor.reset_rise > abort_cycle + abort_bound) begin
      blh_slice_log::error($sformatf("%s: reset_req rose %0d cycles after the abort, bound %0d",
                                     name, env.monitor.reset_rise - abort_cycle, abort_bound));
    end
    check_exit(name, 3, 0);
    blh_slice_log::info($sformatf("%s: done %s, reset_req rose %0d cycles from the abort", name,
                                  seen ? env.fabric.dones[0].result.name() : "none",
                                  env.monitor.reset_rise - abort_cycle));

    restore_defaults();
    env.wait_released(5000);
    env.wait_cycles(4);
    if (env.fabric.dones.size() > 1) blh_slice_log::error($sformatf("%s: more than one done", name));
    env.check_counters();
  endtask
