// Scan-enable pipeline tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_depth(output bit handled);
  handled = 1;
  case (name)
    "depth_bist": depth_bist();
    "depth_overhead": depth_overhead();
    "depth_abort": depth_abort();
    "depth_warm_reset": depth_warm_reset();
    "depth_por": depth_por();
    "sample_kyupy_depth2": sample_kyupy_depth2();
    default: handled = 0;
  endcase
endtask

// Last exit seen by watch_exit: cycles from the port's scan_en fall to the
// reset_req rise, and the scan cells' scan_en in the cycle before the rise
int depth_exit_gap;
bit depth_exit_cells;
bit depth_exit_seen;

// Follow partition p until its reset_req rises
task watch_exit(int unsigned p);
  longint last_fall = -1;
  bit last_scan_en = env.part_vif.scan_en[p];
  bit last_cells = env.part_vif.cell_scan_en[p];
  bit last_reset = env.part_vif.reset_req[p];
  depth_exit_gap   = -1;
  depth_exit_cells = 0;
  depth_exit_seen  = 0;
  for (int unsigned count = 0; count < 2_000_000; count++) begin
    env.wait_cycles(1);
    if (!env.part_vif.scan_en[p] && last_scan_en) last_fall = env.cycle();
    if (env.part_vif.reset_req[p] && !last_reset) begin
      if (last_fall >= 0) depth_exit_gap = int'(env.cycle() - last_fall);
      depth_exit_cells = last_cells;
      depth_exit_seen  = 1;
      return;
    end
    last_scan_en = env.part_vif.scan_en[p];
    last_cells   = env.part_vif.cell_scan_en[p];
    last_reset   = env.part_vif.reset_req[p];
  end
endtask

// Check the exit that watch_exit saw against the wait the depth needs
function void check_depth_exit(string what, int unsigned depth);
  if (!depth_exit_seen) begin
    blh_top_log::error($sformatf("%s: reset_req never rose", what));
    return;
  end
  if (depth_exit_cells)
    blh_top_log::error($sformatf("%s: scan cells saw 1 as reset_req rose", what));
  if (depth_exit_gap >= 0 && depth_exit_gap < int'(depth) + 1) begin
    blh_top_log::error($sformatf(
                       "%s: reset_req rose %0d cycles after scan_en fell, depth %0d needs %0d",
                       what,
                       depth_exit_gap,
                       depth,
                       depth + 1
                       ));
  end
  blh_top_log::info($sformatf(
                    "%s: reset_req %0d cycles after scan_en fell at the port (depth %0d)",
                    what,
                    depth_exit_gap,
                    depth
                    ));
endfunction

// A generic run that a test can abort between launch and capture
function blh_top_run launch_gap_run(int unsigned p, int unsigned depth);
  blh_top_run run;
  run = generic_run(p, 1, 6, 6, 4, 0);
  for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.pulses[d] = 1;
  run.cfg.pulses[0] = 2;
  run.cfg.ratio_code[0] = 2;
  run.cfg.divider = 4;
  run.cfg.se_depth = depth;
  return run;
endfunction

// Wait until partition p is in mid-shift; return 0 if it never gets there
task wait_mid_shift(int unsigned p, int unsigned shifts, output bit reached);
  int unsigned seen = 0;
  reached = 0;
  for (int unsigned count = 0; count < 200_000; count++) begin
    env.wait_cycles(1);
    if (env.part_vif.shift_pulse[p] && env.part_vif.clamp[p]) seen++;
    if (seen >= shifts) begin
      reached = 1;
      return;
    end
  end
  blh_top_log::error($sformatf("partition %0d never reached %0d shift pulses", p, shifts));
endtask

// ---------------------------------------------------------------------------
// BIST runs and overhead at every depth
// ---------------------------------------------------------------------------

task depth_bist();
  program_globals();
  for (int unsigned depth = 0; depth <= 3; depth++) begin
    blh_top_run run;
    run = generic_run(GENERIC_PART, 2, 2, 3, 6);
    run.cfg.se_depth = depth;
    if (depth == 2) run.golden_flip[1] = 1'b1;
    blh_top_log::info($sformatf("BIST run at scan-enable depth %0d", depth));
    fork
      watch_exit(GENERIC_PART);
    join_none
    program_and_run(run);
    check_depth_exit($sformatf("depth %0d run", depth), depth);
  end
endtask

task depth_overhead();
  program_globals();
  for (int unsigned depth = 0; depth <= 3; depth++) begin
    blh_top_run run;
    int measured[$];
    int expected;
    run = overhead_run();
    run.cfg.se_depth = depth;

    // The overhead is measured at the scan cells, behind the pipeline
    collect_overhead(run, $sformatf("depth %0d ", depth), expected, measured);
    if (measured.size() == 0) begin
      blh_top_log::error($sformatf("depth %0d: no pattern boundary measured", depth));
      continue;
    end
    $display(
        "OVERHEAD %s build depth %0d: %0d cycles per pattern beyond shift at the scan cells, divider 2 (%0d domains, model %0d, limit 8, %0d boundaries)",
        BUILD_NAME, depth, measured[0], DOMAINS, expected, measured.size());
    if (measured[0] > 8) blh_top_log::error($sformatf("overhead %0d above 8", measured[0]));
  end
endtask

// ---------------------------------------------------------------------------
// Abort between launch and capture at depth 3
// ---------------------------------------------------------------------------

task depth_abort();
  blh_top_run run;
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  int unsigned waited = 0;
  longint unsigned start;
  int unsigned latency;
  int unsigned p = GENERIC_PART;
  program_globals();
  run = launch_gap_run(p, 3);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);

  // Wait for the launch pulse of domain 0 at the scan cells
  env.sm.request(p);
  while (waited < 200_000) begin
    env.wait_cycles(1);
    waited++;
    if (env.part_vif.capture_edge[p] && env.part_vif.edge_strobe[p][0]) break;
  end
  if (waited >= 200_000) begin
    blh_top_log::error("no launch pulse to abort after");
    return;
  end

  // Raise the abort in the cycle after the launch pulse
  fork
    watch_exit(p);
  join_none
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
  latency = int'(env.cycle() - start);
  $display("ABORT %s build depth 3: %0d cycles from sm_abort to clamp and reset_req, bound 64",
           BUILD_NAME, latency);
  if (latency > 64) begin
    blh_top_log::error($sformatf("clamp and reset_req %0d cycles after the abort", latency));
  end

  // Check the end of the run
  env.wait_done(p, 20_000, done, seen);
  if (seen) blh_top_log::check("sm_result after the abort", done.result, MODEL_ABORTED);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error("no fault report after the abort");
  else blh_top_log::check("fault code after the abort", report.code, MODEL_ABORTED);
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  check_depth_exit("abort between launch and capture", 3);
  env.check_counters();

  // Run again to the end at depth 3
  run = launch_gap_run(p, 3);
  program_and_run(run);
endtask

// ---------------------------------------------------------------------------
// Resets in mid-shift at depth 3
// ---------------------------------------------------------------------------

// A warm reset loses the depth, so recovery must wait as for depth 3 (DR-13)
task depth_warm_reset();
  blh_top_run run;
  blh_top_done_t done;
  blh_top_report_t report;
  blh_tb_part_knobs_t knobs;
  bit seen;
  bit reached;
  int unsigned p = GENERIC_PART;
  program_globals();
  run = generic_run(p, 1, 8, 8, 8, 0);
  run.cfg.se_depth = 3;
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  env.sm.request(p);
  wait_mid_shift(p, 12, reached);
  if (!reached) return;

  // Assert rst_n alone through the edge after which the internal reset asserts
  fork
    watch_exit(p);
  join_none
  knobs = env.part_vif.knobs[p];
  knobs.cg_check_off = 1'b1;
  env.part_vif.knobs[p] = knobs;
  env.part_vif.cfg_stop[p] = 1'b1;
  void'(env.scoreboard.stop(p));
  env.part_vif.rst_n = 1'b0;
  env.wait_cycles(WARM_RESET_EDGE);
  env.part_vif.rst_n = 1'b1;
  blh_top_log::info("warm reset in mid-shift at depth 3 released");

  // Recovery ends with RECOVERED and a fault report
  env.wait_done(p, 20_000, done, seen);
  if (seen) blh_top_log::check("sm_result after recovery", done.result, MODEL_RECOVERED);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error("no fault report after recovery");
  else blh_top_log::check("fault code after recovery", report.code, MODEL_RECOVERED);
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  knobs = env.part_vif.knobs[p];
  knobs.cg_check_off = 1'b0;
  env.part_vif.knobs[p] = knobs;
  check_depth_exit("recovery after a warm reset", 3);
  env.check_counters();

  // Program again after the warm reset and run to the end at depth 3
  program_globals();
  run = generic_run(p, 2, 2, 3, 6);
  run.cfg.se_depth = 3;
  program_and_run(run);
endtask

// por_n alone resets the partition with the block, so its scan cells see 0
// while every domain clock runs (DR-14)
task depth_por();
  blh_top_run run;
  bit reached;
  int unsigned strobes = 0;
  int unsigned p = GENERIC_PART;
  program_globals();
  run = generic_run(p, 1, 8, 8, 8, 0);
  run.cfg.se_depth = 3;
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.arm(run, 0);
  env.sm.request(p);
  wait_mid_shift(p, 12, reached);
  if (!reached) return;

  // Assert por_n alone and watch the scan cells. The checkers clear their
  // counts in a power-on reset, so report them first.
  env.check_counters();
  env.part_vif.cfg_stop[p] = 1'b1;
  env.disarm(p);
  env.part_vif.por_n = 1'b0;
  for (int unsigned i = 0; i < 8; i++) begin
    env.wait_cycles(1);
    if (env.part_vif.cell_scan_en[p]) begin
      blh_top_log::error($sformatf("scan cells see scan_en 1 in cycle %0d of por_n", i));
    end
    if (env.part_vif.scan_en[p] || env.part_vif.clamp[p] || env.part_vif.reset_req[p] ||
        env.part_vif.cg_en[p] != '1) begin
      blh_top_log::error($sformatf("partition %0d outputs not at mission values during por_n", p));
    end
    if (env.part_vif.edge_strobe[p] != '0) strobes++;
  end
  env.part_vif.por_n = 1'b1;
  blh_top_log::info($sformatf("por_n in mid-shift at depth 3: %0d cycles with domain edges", strobes
                    ));
  if (strobes == 0) blh_top_log::error("no domain edge during por_n");
  env.wait_cycles(20);
  env.wait_released(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_counters();

  // Program again after the power-on reset and run to the end at depth 3
  program_globals();
  run = generic_run(p, 2, 2, 3, 6);
  run.cfg.se_depth = 3;
  program_and_run(run);
endtask

// ---------------------------------------------------------------------------
// Sample partition against kyupy at depth 2
// ---------------------------------------------------------------------------

task sample_kyupy_depth2();
  blh_top_log::info("sample partition run at scan-enable depth 2");
  blh_run_config::default_se_depth = 2;
  sample_kyupy();
  blh_run_config::default_se_depth = 0;

  // Check that the run really had depth 2 in the partition and in TIMING
  blh_top_log::check("partition 0 scan-enable depth", env.part_vif.knobs[0].se_depth, 2);
  env.apb.read_check(blh_top_regs::window(0, blh_top_regs::TIMING), 32'h200, 32'h300,
                     "TIMING.se_depth");
endtask
