// Slice tests of the scan entry, included in blh_slice_tests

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
