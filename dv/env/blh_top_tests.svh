// Top-level tests

class blh_top_tests;
  localparam int unsigned PARTS = blh_build_pkg::NUM_PARTITIONS;
  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;
  localparam int unsigned GROUPS = blh_pkg::NUM_GROUPS;
  localparam int unsigned GENERIC_PART = 1;
  localparam string BUILD_NAME = (PARTS > 4) ? "large" : "small";

  blh_top_env env;
  string name;
  longint unsigned watchdog_cycles = 200_000;
  string out_dir = ".";

  function new(virtual blh_apb_if apb_vif, virtual blh_tap_if tap_vif, virtual blh_sm_if sm_vif,
               virtual blh_ate_if ate_vif, virtual blh_part_if part_vif);
    env = new(apb_vif, tap_vif, sm_vif, ate_vif, part_vif);
  endfunction

  // Run +TEST under the cycle watchdog and report the verdict
  task main();
    bit finished = 0;
    longint unsigned limit;
    if (!$value$plusargs("TEST=%s", name)) name = "bist_e2e";
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_cycles = limit;
    void'($value$plusargs("OUT=%s", out_dir));
    env.part_vif.sample_select = env.part_vif.sample_built && !$test$plusargs("PART0_GENERIC");
    blh_top_log::context_name  = name;
    $display(
        "top test %s, %s build: %0d partitions, %0d chains, %0d domains, %0d ATE groups, %0d reach stages",
        name, BUILD_NAME, PARTS, CHAINS, DOMAINS, GROUPS, blh_pkg::FABRIC_STAGES);
    fork
      begin
        env.power_on();
        dispatch();
        env.wait_cycles(20);
        env.check_ends();
        env.check_counters();
        finished = 1;
      end
      begin
        // Start after the first edge, because cycle is random before it
        env.wait_cycles(1);
        wait (env.part_vif.cycle >= watchdog_cycles);
        blh_top_log::error($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
      end
    join_any
    if (finished && env.total_errors() == 0) begin
      $display("PASS %s (%s build, %0d cycles)", name, BUILD_NAME, env.part_vif.cycle);
      $finish;
      return;
    end
    $display("FAIL %s (%s build): %0d errors, %0d partition checker errors%s", name, BUILD_NAME,
             env.total_errors(), env.partition_errors(), finished ? "" : ", did not finish");
    $fatal(1, "test %s failed", name);
  endtask

  task dispatch();
    case (name)
      "bist_e2e": bist_e2e();
      "bist_wrong_golden": bist_wrong_golden();
      "bist_x_source": bist_x_source();
      "dr01_top": dr01_top();
      "overhead": overhead();
      "sample_kyupy": sample_kyupy();
      default: begin
        bit handled = 0;
        if (!handled) dispatch_clock(handled);
        if (!handled) dispatch_depth(handled);
        if (!handled) dispatch_ate(handled);
        if (!handled) dispatch_diag(handled);
        if (!handled) dispatch_diag_limits(handled);
        if (!handled) dispatch_results(handled);
        if (!handled) dispatch_random(handled);
        if (!handled) dispatch_reset(handled);
        if (!handled) dispatch_reset_inputs(handled);
        if (!handled) dispatch_recovery(handled);
        if (!handled) dispatch_abort(handled);
        if (!handled) dispatch_sched(handled);
        if (!handled) dispatch_tap(handled);
        if (!handled) dispatch_access(handled);
        if (!handled) dispatch_access_window(handled);
        if (!handled) dispatch_reset_once(handled);
        if (!handled) dispatch_run_ends(handled);
        if (!handled) dispatch_kept_abort(handled);
        if (!handled) dispatch_ate_owner(handled);
        if (!handled) dispatch_ate_queued(handled);
        if (!handled) dispatch_tap_reset(handled);
        if (!handled) blh_top_log::error($sformatf("no test named %s", name));
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Budget, costs and priorities for a quiet start
  task program_globals(int unsigned budget = 100);
    env.apb.write(blh_top_regs::BUDGET, budget);
    env.scoreboard.budget_write(budget);
    for (int unsigned p = 0; p < PARTS; p++) begin
      env.apb.write(blh_top_regs::part_cost(p), 32'h100 | 32'(2 + p % 3));
      env.scoreboard.cost[p] = 2 + p % 3;
    end
  endtask

  // A BIST run on a generic partition with random timing inside the legal set
  function blh_top_run generic_run(int unsigned p, int unsigned intervals,
                                   int unsigned min_patterns, int unsigned max_patterns,
                                   int unsigned length, bit random_timing = 1);
    blh_top_run run = new(p);
    run.cfg.chain_length = length;
    run.cfg.divider = 2;
    if (random_timing) begin
      run.cfg.dead_pre  = $urandom % 3;
      run.cfg.dead_post = $urandom % 3;
      for (int unsigned d = 0; d < DOMAINS; d++) begin
        run.cfg.pulses[d]  = 1 + $urandom % 2;
        run.cfg.stagger[d] = $urandom % 4;
      end
      // Give domain 1 a 1:2 ratio, which needs an even divider
      run.cfg.ratio_code[1] = 1;
      run.cfg.divider = 2 * (1 + $urandom % 2);
      run.cfg.chain_mask = blh_run_model::random_mask(10);
      run.random_weights();
    end
    run.random_table(intervals, min_patterns, max_patterns, random_timing);
    return run;
  endfunction

  // Cycle of sm_done for a wait that expires. A wait that opens with a
  // request change starts the cycle before the change shows, and one before
  // its request two cycles before the request would show. The expiry comes
  // timeout cycles after the start, and its end leaves the sequencer in the
  // next cycle and takes L cycles to sm_done.
  function longint unsigned expiry_done_cycle(longint unsigned change, int unsigned timeout,
                                              bit before_request);
    return change + timeout + blh_pkg::FABRIC_ROUND_TRIP / 2 + blh_pkg::UNIT_PORT_STAGES + 2 -
        longint'(before_request);
  endfunction

  // Edge after which the guard freezes, counting edge 1 as the first that samples rst_n low
  function int unsigned guard_freeze_edge();
    return 3 + blh_pkg::FABRIC_STAGES;
  endfunction

  // Edge after which the guard thaws, for a pulse first sampled high at edge high_edge
  function int unsigned guard_thaw_edge(int unsigned high_edge);
    int unsigned stages = blh_pkg::FABRIC_STAGES;
    int unsigned late_edge = (high_edge > 4 + stages) ? high_edge : 4 + stages;
    return (stages <= 2) ? late_edge + 8 : late_edge + 6 + stages;
  endfunction

  // Wait states of an APB read set up in the cycle after a warm reset of low_cycles. Its first
  // access cycle ends at edge low_cycles + 2, so it keeps its two waits when that is no later
  // than the freeze. Otherwise it is taken at the end of the first cycle after the thaw and has
  // PREADY two cycles later.
  function void first_read_waits(int unsigned low_cycles, output int unsigned min_waits,
                                 output int unsigned max_waits);
    if (low_cycles + 2 <= guard_freeze_edge()) min_waits = 2;
    else min_waits = guard_thaw_edge(low_cycles + 1) + 1 - low_cycles;
    max_waits = min_waits;
  endfunction

  // Check that an expiry's sm_done came in the one cycle the rule gives
  function void check_expiry(string what, longint unsigned change, longint unsigned done_at,
                             int unsigned timeout, bit before_request = 0);
    longint unsigned expected = expiry_done_cycle(change, timeout, before_request);
    if (change == 0 || done_at == 0) begin
      blh_top_log::error(
          $sformatf(
          "%s: expiry not timed (request change in cycle %0d, sm_done %0d)", what, change, done_at
          ));
      return;
    end
    blh_top_log::info($sformatf(
                      "%s: request change in cycle %0d, timeout %0d, sm_done in %0d, expected %0d",
                      what,
                      change,
                      timeout,
                      done_at,
                      expected
                      ));
    if (done_at != expected) begin
      blh_top_log::error($sformatf(
                         "%s: sm_done of the expiry in cycle %0d, expected %0d (%0d cycles off)",
                         what,
                         done_at,
                         expected,
                         longint'(done_at) - longint'(expected)
                         ));
    end
  endfunction

  // Program a run, read it back, and run it to the end
  task program_and_run(blh_top_run run, bit from_software = 0, int unsigned limit = 400000);
    run.compute();
    env.program_config(run);
    env.program_table(run);
    env.check_programmed(run);

    // A rerun may wait for its grant and for the fail log, so its pulse spacing is not exact
    env.run_and_check(run, limit, !run.cfg.diag_en, 0, from_software);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One generic partition end to end
  task bist_e2e();
    blh_top_run run;
    bit [31:0] word;
    bit [31:0] build_word;

    // Check the identification registers
    build_word = {
      4'h0,
      8'(blh_build_pkg::NUM_CHANNELS),
      4'(DOMAINS),
      8'(blh_build_pkg::MAX_CHAIN_LEN),
      8'(PARTS)
    };
    env.apb.read_check(blh_top_regs::ID, 32'h424C_0100, '1, "ID");
    env.apb.read_check(blh_top_regs::BUILD, build_word, '1, "BUILD");
    env.apb.read_check(blh_top_regs::CHAINS, CHAINS, '1, "CHAINS");
    env.apb.read_check(blh_top_regs::window(GENERIC_PART, blh_top_regs::RESULT), 32'h0F, '1,
                       "RESULT after reset");
    program_globals();
    env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1);

    // Check the APB error responses
    env.apb.write(blh_top_regs::ID, 32'h1234_5678, 1);
    env.apb.read(16'h000C, word, 1);
    env.apb.write(blh_top_regs::table_part(GENERIC_PART, 0, 'h14), 32'h0, 1);
    env.apb.write(blh_top_regs::table_part(GENERIC_PART, 0, 'h00), 32'h0, 1, 4'h3);
    env.apb.read_check(blh_top_regs::ID, 32'h424C_0100, '1, "ID after a refused write");

    // Configure and run
    run = generic_run(GENERIC_PART, 3, 2, 3, 8);
    program_and_run(run);

    // Check the done interrupt and its W1C clear
    env.apb.read_check(blh_top_regs::IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.done");
    if (!env.sm.vif.irq) blh_top_log::error("irq low with IRQ_STATUS.done enabled");
    env.apb.write(blh_top_regs::IRQ_STATUS, 32'h1);
    env.apb.read_check(blh_top_regs::IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS.done after W1C");
    env.wait_cycles(2);
    if (env.sm.vif.irq) blh_top_log::error("irq high after W1C clear");

    // Run the same table again from software
    env.apb.read(blh_top_regs::RUNNING, word);
    blh_top_log::check("RUNNING", word, 0);
    env.run_and_check(run, 400000, 1, 0, 1);
  endtask

  // One wrong golden signature fails its interval
  task bist_wrong_golden();
    blh_top_run run;
    program_globals();
    run = generic_run(GENERIC_PART, 3, 1, 3, 6);
    run.golden_flip[1] = 1'b1;
    program_and_run(run);
    if (run.model.result != MODEL_FAIL || run.model.fail_bitmap != 16'h2) begin
      blh_top_log::error($sformatf(
                         "model gives result %0d bitmap %h for a flipped golden",
                         run.model.result,
                         run.model.fail_bitmap
                         ));
    end
  endtask

  // An unmasked X source fails, a masked one passes
  task bist_x_source();
    blh_top_run  run;
    int unsigned first_chain = 5;
    int unsigned x_count = 4;
    program_globals();
    env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1F);

    // Run with the X sources unmasked. An X matches the model's assumed value
    // by chance, so each interval unloads 32 X bits from four chains, which
    // leaves an interval that passes by chance at odds of one in 2^32.
    run = generic_run(GENERIC_PART, 2, 8, 8, 5, 0);
    for (int unsigned c = first_chain; c < first_chain + x_count; c++) run.x_chains[c] = 1'b1;
    program_and_run(run);
    if (run.model.result != MODEL_FAIL) blh_top_log::error("model passes an unmasked X source");

    // Run again with the chains masked
    run = generic_run(GENERIC_PART, 2, 2, 2, 5, 0);
    for (int unsigned c = first_chain; c < first_chain + x_count; c++) begin
      run.x_chains[c] = 1'b1;
      run.cfg.chain_mask[c] = 1'b1;
    end
    program_and_run(run);
    if (run.model.result != MODEL_PASS) blh_top_log::error("model fails a masked X source");
  endtask

  // Interval k is compared after its last response (DR-01)
  task dr01_top();
    blh_top_run run;
    program_globals();

    // Defect seen only by interval 0's last pattern, diagnosis on
    run = generic_run(GENERIC_PART, 2, 1, 1, 4, 0);
    run.cfg.diag_en = 1'b1;
    run.defect_enable = 1;
    run.defect_chain = 3;
    run.defect_position = 1;
    run.defect_window = 0;
    program_and_run(run);
    blh_top_log::check("model bitmap with a window 0 defect", run.model.fail_bitmap, 1);
    if (run.model.records.size() != 2 || run.model.records[1].kind != 1 ||
        run.model.records[1].pattern != 0) begin
      blh_top_log::error("model records do not name pattern 0 of interval 0");
    end

    // Defect seen only by the run's last pattern
    run = generic_run(GENERIC_PART, 2, 1, 1, 4, 0);
    run.defect_enable = 1;
    run.defect_chain = 6;
    run.defect_position = 2;
    run.defect_window = 1;
    program_and_run(run);
    blh_top_log::check("model bitmap with a last-window defect", run.model.fail_bitmap, 2);
  endtask

  // Run at divider 2 with one cycle of dead time each side and a launch and
  // a capture pulse in every domain, as the overhead target is measured
  function blh_top_run overhead_run();
    blh_top_run run;
    run = generic_run(GENERIC_PART, 1, 6, 6, 4, 0);
    run.cfg.divider = 2;
    run.cfg.dead_pre = 1;
    run.cfg.dead_post = 1;
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      run.cfg.pulses[d] = 2;
      run.cfg.stagger[d] = d;
      run.cfg.ratio_code[d] = 0;
    end
    return run;
  endfunction

  // Collect the overhead of every pattern boundary while the run goes, and
  // compare each with the model. The label starts each error message.
  task collect_overhead(blh_top_run run, string label, output int expected, output int measured[$]);
    int seen[$];
    bit running = 1;
    run.compute();
    expected = run.model.overhead();
    env.program_config(run);
    env.program_table(run);
    fork
      env.run_and_check(run);
      while (running) begin
        env.wait_cycles(1);
        if (env.part_vif.overhead_valid[GENERIC_PART]) begin
          seen.push_back(env.part_vif.overhead[GENERIC_PART]);
        end
      end
    join_any
    running  = 0;
    measured = seen;
    foreach (measured[i]) begin
      if (measured[i] != expected) begin
        blh_top_log::error(
            $sformatf("%sboundary %0d: overhead %0d, model %0d", label, i, measured[i], expected));
      end
    end
  endtask

  // Per-pattern overhead at the partition ports
  task overhead();
    int measured [$];
    int expected;
    program_globals();
    collect_overhead(overhead_run(), "", expected, measured);
    if (measured.size() == 0) begin
      blh_top_log::error("no pattern boundary measured");
      return;
    end
    $display(
        "OVERHEAD %s build: %0d cycles per pattern beyond shift at divider 2 (%0d domains, model %0d, limit 8, %0d boundaries)",
        BUILD_NAME, measured[0], DOMAINS, expected, measured.size());
    if (measured[0] > 8) blh_top_log::error($sformatf("overhead %0d above 8", measured[0]));
  endtask

  `include "blh_top_sample.svh"
  `include "blh_top_tests_clock.svh"
  `include "blh_top_tests_depth.svh"
  `include "blh_top_tests_ate.svh"
  `include "blh_top_tests_diag.svh"
  `include "blh_top_tests_diag_limits.svh"
  `include "blh_top_tests_results.svh"
  `include "blh_top_tests_random.svh"
  `include "blh_top_tests_random_phases.svh"
  `include "blh_top_tests_reset.svh"
  `include "blh_top_tests_reset_inputs.svh"
  `include "blh_top_tests_sched.svh"
  `include "blh_top_tests_recovery.svh"
  `include "blh_top_tests_abort.svh"
  `include "blh_top_tests_tap.svh"
  `include "blh_top_tests_access.svh"
  `include "blh_top_tests_access_window.svh"
  `include "blh_top_tests_reset_once.svh"
  `include "blh_top_tests_run_ends.svh"
  `include "blh_top_tests_kept_abort.svh"
  `include "blh_top_tests_ate_owner.svh"
  `include "blh_top_tests_ate_queued.svh"
  `include "blh_top_tests_tap_reset.svh"
endclass
