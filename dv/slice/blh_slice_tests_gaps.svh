  // ---------------------------------------------------------------------------
  // Aborts that the scheduler never forwards
  // ---------------------------------------------------------------------------

  // An abort in the first cycles after a warm reset, with nothing running,
  // and an abort to a faulted partition. Neither may give a done or move a
  // port, and the faulted partition still recovers with RECOVERED.
  task abort_start_faulted();
    blh_slice_run run;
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
    run = env.new_run("abort_faulted", 1, 1, 4);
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
