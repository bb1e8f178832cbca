// Slice tests of a recovering slice, included in blh_slice_tests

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
