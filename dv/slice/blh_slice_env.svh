// Slice testbench environment

// Owns the fabric driver and the monitor, runs them every cycle, and gives
// the tests their run, wait and check steps
class blh_slice_env;
  virtual blh_slice_if vif;
  int unsigned partition;
  blh_slice_fabric fabric;
  blh_slice_monitor monitor;
  longint now;
  event ticked;
  // Cycle at which the testbench watchdog stops the test
  longint cycle_limit;

  // Overhead figures seen by the invariant checker
  int overhead_worst;
  int unsigned overhead_samples;

  function new(virtual blh_slice_if vif, int unsigned partition);
    this.vif = vif;
    this.partition = partition;
    fabric = new(vif, partition);
    monitor = new(vif);
    now = 0;
  endfunction

  // Run the fabric and the monitor at every falling clock edge
  task run_clock();
    forever begin
      @(negedge vif.clk);
      now = longint'(vif.cycle);
      blh_slice_log::now = now;
      monitor.tick(now);
      fabric.tick(now);
      if (vif.overhead_valid) begin
        overhead_samples++;
        if (vif.overhead > overhead_worst) overhead_worst = vif.overhead;
        if (vif.overhead != vif.expected_overhead && vif.cfg_strict) begin
          blh_slice_log::error($sformatf(
                               "pattern overhead %0d cycles, capture timing gives %0d",
                               vif.overhead,
                               vif.expected_overhead
                               ));
        end
      end
      ->ticked;
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(ticked);
  endtask

  // Put every input in its reset state and run a power-on reset
  task power_on();
    // Give the first power-on reset a falling edge, so the slice's reset
    // synchronizers clear before the first clock edge
    if (vif.por_n !== 1'b1 || vif.rst_n !== 1'b1) begin
      vif.por_n = 1'b1;
      vif.rst_n = 1'b1;
      #1;
    end
    vif.por_n = 1'b0;
    vif.rst_n = 1'b0;
    vif.guard_freeze = 1'b1;
    vif.down = '0;
    vif.snap_word = '0;
    vif.glb_cfg = '0;
    vif.glb_cfg.quiesce_timeout = 16'hFFFF;
    vif.glb_cfg.reset_timeout = 16'hFFFF;
    vif.glb_cfg.log_stall_limit = 16'h0100;
    vif.glb_cfg.rerun_limit = 24'hFF_FFFF;
    vif.ratio = '0;
    vif.knobs = default_knobs(4);
    vif.cfg_active = 1'b0;
    vif.cfg_strict = 1'b0;
    vif.cfg_stop = 1'b0;
    vif.timing_cfg = '0;
    wait_cycles(8);
    release_power_on();
    wait_cycles(8);
  endtask

  // Release por_n, then rst_n, then the freeze as the reset controller does,
  // and wait until the thaw is a cycle from the slice's guard
  task release_power_on();
    vif.por_n = 1'b1;
    wait_cycles(3);
    vif.rst_n = 1'b1;
    wait_cycles(RESET_FREEZE_TRAIL);
    vif.guard_freeze = 1'b0;
    wait_cycles(blh_slice_fabric::FREEZE_TRANSIT - 1);
  endtask

  // Set the partition up for a run: chain length, faults and clock ratios
  function void prepare_partition(blh_slice_run run);
    blh_tb_part_knobs_t knobs;
    knobs = vif.knobs;
    run.apply_knobs(knobs);
    vif.knobs = knobs;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) vif.ratio[d] = 2'(run.cfg.ratio_code[d]);
  endfunction

  // Snapshot a run into the slice and start it
  task start_run(blh_slice_run run, bit strict = 0, bit noise = 1);
    bit [31:0] words[$];
    blh_slice_log::context_name = run.name;
    prepare_partition(run);
    for (int unsigned k = 0; k < MAX_INTERVALS; k++) fabric.table_entries[k] = run.table_entry(k);
    fabric.clear_observations();
    if (run.cfg.ate_mode) begin
      fabric.ate_in_stream = run.ate_stream;
      if ($test$plusargs("SHIFT_DUMP"))
        foreach (run.ate_stream[i]) $display("WORD %0d %h", i, run.ate_stream[i]);
    end else begin
      fabric.ate_in_stream.delete();
    end
    run.snap_words(words);
    if ($test$plusargs("SHIFT_DUMP")) begin
      $display("MASK %h", run.cfg.chain_mask);
      foreach (run.entries[k]) begin
        $display("GOLDEN %0d %h %0d %h", k, run.entries[k].golden, run.entries[k].patterns,
                 run.entries[k].tp_en);
      end
    end
    fabric.queue_snapshot(words, noise);
    while (!fabric.snapshot_sent()) wait_cycles(1);
    wait_cycles(1 + ($urandom % 3));
    monitor.expect_run(run);
    vif.timing_cfg = run.timing();
    vif.cfg_strict = strict;
    vif.cfg_stop = 1'b0;
    vif.cfg_active = 1'b1;
    fabric.start_request = 1;
    wait_cycles(1);
    if (noise) fabric.queue_noise(4);
  endtask

  // Wait for the run's done pulse; return 0 on timeout
  task wait_done(int unsigned limit, output bit seen);
    int unsigned count;
    count = 0;
    seen  = 0;
    while (count < limit) begin
      if (fabric.dones.size() > 0) begin
        seen = 1;
        return;
      end
      wait_cycles(1);
      count++;
    end
    blh_slice_log::error($sformatf(
                         "no done within %0d cycles (shifts %0d, ATE words sent %0d of %0d, credits %0d, ATE words out %0d)",
                         limit,
                         monitor.shifts,
                         fabric.ate_words_sent,
                         fabric.ate_words_sent + fabric.ate_in_stream.size(),
                         fabric.ate_in_credits,
                         fabric.ate_out_words.size()
                         ));
  endtask

  // Wait until the partition is back in mission mode with the slice idle
  task wait_released(int unsigned limit);
    int unsigned count;
    count = 0;
    while (count < limit) begin
      if (vif.in_service && !vif.quiesce_req && !vif.up.status.busy &&
          monitor.port_ctrl() == PART_CTRL_MISSION) begin
        return;
      end
      wait_cycles(1);
      count++;
    end
    blh_slice_log::error($sformatf("partition not back in service within %0d cycles", limit));
  endtask

  // Run a configuration to its end and compare everything with the model
  task run_and_check(blh_slice_run run, bit strict = 0, int unsigned limit = 200000);
    bit seen;
    start_run(run, strict);
    wait_done(limit, seen);
    vif.cfg_active = 1'b0;
    monitor.stop();
    if (seen) begin
      check_single_done();
      monitor.check_complete(fabric.dones[0], fabric.records, fabric.ate_out_words);
      if (fabric.record_dropped_cycles != 0) blh_slice_log::error("record dropped");
      if (run.cfg.ate_mode && fabric.ate_words_sent != run.ate_stream.size()) begin
        blh_slice_log::error($sformatf(
                             "%0d ATE input words taken, stream has %0d",
                             fabric.ate_words_sent,
                             run.ate_stream.size()
                             ));
      end
    end
    wait_released(2000);
    if (!seen) begin
      blh_slice_log::info("power-on reset to free the slice for the next run");
      power_on();
    end
    check_counters();
  endtask

  // Check that exactly one done came for this run
  task check_single_done();
    wait_cycles(4);
    if (fabric.dones.size() != 1) begin
      blh_slice_log::error($sformatf("%0d done pulses for one run", fabric.dones.size()));
    end
  endtask

  // Report the counters of the partition models and checkers when they grow
  int unsigned counters_seen;

  function void check_counters();
    int unsigned total;
    total = vif.mission_errors + vif.neighbour_errors + vif.protocol_errors + vif.select_errors +
        vif.reentry_errors + vif.timing_errors;
    if (total != counters_seen) begin
      blh_slice_log::error($sformatf(
                           "checker counts: mission %0d neighbour %0d protocol %0d select %0d reentry %0d timing %0d",
                           vif.mission_errors,
                           vif.neighbour_errors,
                           vif.protocol_errors,
                           vif.select_errors,
                           vif.reentry_errors,
                           vif.timing_errors
                           ));
      counters_seen = total;
    end
  endfunction

  // Total of every error source
  function int unsigned total_errors();
    return blh_slice_log::errors + vif.mission_errors + vif.neighbour_errors +
        vif.protocol_errors + vif.select_errors + vif.reentry_errors + vif.timing_errors;
  endfunction

  // Make a small BIST run with default timing
  function blh_slice_run new_run(string name, int unsigned intervals = 1, int unsigned patterns = 2,
                                 int unsigned length = 4);
    blh_slice_run run;
    run = new(name, partition);
    run.cfg.chain_length = length;
    run.cfg.divider = 2;
    run.random_table(intervals, patterns, patterns);
    return run;
  endfunction
endclass
