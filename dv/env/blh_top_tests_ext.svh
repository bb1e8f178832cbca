// ATE, TAP, random and sample-partition tests, included in blh_top_tests

// ATE run with every output word checked, the final unload included (DR-07)
task ate_run();
  blh_top_run run;
  blh_top_done_t done;
  blh_ate_word_t words[$];
  bit owner_enable[];
  int unsigned owner_partition[];
  bit seen;
  int unsigned result;
  int unsigned count;
  int unsigned width;
  int unsigned p = GENERIC_PART;
  int unsigned wrong = 0;

  program_globals();
  run = generic_run(p, 2, 2, 2, 6, 0);
  run.cfg.ate_mode = 1'b1;
  run.cfg.ate_count_code = (GROUPS > 1) ? 1 : 0;
  run.cfg.ate_base = (GROUPS > 1) ? 2 : 0;
  run.cfg.ate_init_cycles = 3;
  run.compute();
  count = run.cfg.ate_groups();
  width = run.cfg.ate_width();

  // Hand the groups to the partition
  owner_enable = new[GROUPS];
  owner_partition = new[GROUPS];
  for (int unsigned g = 0; g < GROUPS; g++) begin
    owner_enable[g] = (g >= run.cfg.ate_base && g < run.cfg.ate_base + count);
    owner_partition[g] = owner_enable[g] ? p : 0;
    env.apb.write(blh_top_regs::ate_owner(g), owner_enable[g] ? (32'h100 | p) : 32'h0);
  end
  env.program_config(run);
  env.program_table(run);
  result = run.model.outcome(run.expected_crc, owner_enable, owner_partition);
  blh_top_log::check("model outcome of the ATE run", result, MODEL_PASS);

  // Run with random valid and ready on the groups
  env.ate.load_stream(run.ate_stream, run.cfg.ate_base, count);
  blh_top_log::info($sformatf(
                    "ATE run: %0d groups from %0d, %0d input words, %0d output words",
                    count,
                    run.cfg.ate_base,
                    run.ate_stream.size(),
                    run.model.ate_out.size()
                    ));
  env.arm(run, 0);
  env.sm.request(p);
  env.wait_done(p, 400000, done, seen);
  if (seen) begin
    blh_top_log::check("ATE sm_result", done.result, result);
    env.wait_released(p);
    env.scoreboard.check_complete(p);
  end
  env.disarm(p);
  env.wait_cycles(20);

  // Check every input beat taken and every output word
  for (int unsigned j = 0; j < count; j++) begin
    blh_top_log::check($sformatf("ATE group %0d input beats taken", run.cfg.ate_base + j),
                       env.ate.in_taken[run.cfg.ate_base+j], run.ate_stream.size());
  end
  env.ate.output_words(run.cfg.ate_base, count, words);
  blh_top_log::check("ATE output words", words.size(), run.model.ate_out.size());
  foreach (run.model.ate_out[i]) begin
    blh_model_ate_out_t item = run.model.ate_out[i];
    if (i >= words.size()) break;
    if (((words[i] ^ item.word) & ~item.unknown) != '0) begin
      wrong++;
      if (wrong <= 4) begin
        blh_top_log::error($sformatf(
                           "ATE output word %0d (pattern %0d shift %0d): %h, model %h",
                           i,
                           item.pattern,
                           item.shift,
                           words[i],
                           item.word
                           ));
      end
    end
  end
  blh_top_log::info($sformatf("ATE run: %0d output words checked, %0d wrong", words.size(), wrong));
  env.check_outcome(run, result, 0);
endtask

// OpenOCD drives the TAP over remote_bitbang
task tap_openocd();
  string cfg_path;
  string log_path;
  string command;
  string line;
  int port;
  int file;
  int unsigned commands;
  bit quit;
  bit passed = 0;
  bit [31:0] idcode;
  bit [31:0] word;

  if (!$value$plusargs("OPENOCD_CFG=%s", cfg_path)) cfg_path = "dv/tests/cases/blh_openocd.cfg";
  log_path = {out_dir, "/openocd.log"};

  // Check the agent's own IDCODE scan first
  env.tap.reset();
  env.tap.read_idcode(idcode);
  blh_top_log::check("IDCODE from the TAP agent", idcode, 32'h1B1E_0001);
  env.tap.write(blh_top_regs::part_cost(2), 32'h0000_0235);
  env.tap.read(blh_top_regs::part_cost(2), word);
  blh_top_log::check("PART_COST written and read by the TAP agent", word, 32'h0000_0235);
  env.apb.read_check(blh_top_regs::part_cost(2), 32'h0000_0235, '1, "PART_COST written over TAP");

  // Repeat with tck stopped at random points, as OpenOCD's adapter stops it
  env.tap.stop_tck = 1;
  for (int unsigned i = 0; i < 4; i++) begin
    bit [31:0] value = 32'h0000_0100 | (32'h11 * (i + 1));
    env.tap.write(blh_top_regs::part_cost(3), value);
    env.tap.read(blh_top_regs::part_cost(3), word);
    blh_top_log::check("PART_COST over TAP with tck stops", word, value);
    env.apb.read_check(blh_top_regs::part_cost(3), value, '1,
                       "PART_COST written over TAP with tck stops");
  end
  env.tap.stop_tck = 0;

  // Pulse trst_n after an access with tck stopped, then write at once
  env.tap.stop();
  env.wait_cycles(20);
  env.tap.reset();
  env.tap.read_idcode(idcode);
  blh_top_log::check("IDCODE after trst_n", idcode, 32'h1B1E_0001);
  env.tap.write(blh_top_regs::part_cost(3), 32'h0000_0377);
  env.apb.read_check(blh_top_regs::part_cost(3), 32'h0000_0377, '1,
                     "PART_COST written over TAP just after trst_n");
  env.tap.stop();

  // Start OpenOCD against the DPI-C server
  env.tap.trace = $test$plusargs("TAP_TRACE");
  port = blh_rbb_open(0);
  if (port <= 0) begin
    blh_top_log::error("remote_bitbang server could not listen on 127.0.0.1");
    return;
  end
  command = $sformatf("openocd -c 'set BLH_PORT %0d' -f %s > %s 2>&1 &", port, cfg_path, log_path);
  blh_top_log::info($sformatf("remote_bitbang on 127.0.0.1:%0d, running %s", port, command));
  void'($system(command));
  env.tap.serve_remote(2_000_000, commands, quit);
  blh_rbb_close();
  blh_top_log::info($sformatf("OpenOCD sent %0d commands", commands));
  if (!quit) blh_top_log::error("OpenOCD did not close the connection");

  // Read OpenOCD's verdict from its log once it has exited
  void'($system("sleep 1"));
  file = $fopen(log_path, "r");
  if (file == 0) begin
    blh_top_log::error($sformatf("cannot read %s", log_path));
  end else begin
    while ($fgets(
        line, file
    )) begin
      if (line.len() > 4 && line.substr(0, 3) == "BLH ") $write("openocd: %s", line);
      if (line == "BLH OPENOCD PASS\n") passed = 1;
    end
    $fclose(file);
  end
  if (!passed) blh_top_log::error("OpenOCD did not report BLH OPENOCD PASS");

  // Check the value OpenOCD wrote over APB
  env.apb.read(blh_top_regs::HOLD_LIMIT, word);
  blh_top_log::check("HOLD_LIMIT written by OpenOCD, read over APB", word, 32'h5EED_B175);
endtask

// ---------------------------------------------------------------------------
// Random concurrent runs
// ---------------------------------------------------------------------------

blh_top_run random_runs[PARTS];
int unsigned table_version[PARTS];
blh_top_run next_runs[PARTS];
bit tracking;
int unsigned completed[PARTS];
int unsigned aborted[PARTS];
int unsigned budget_ends[PARTS];
int unsigned run_starts[PARTS];
int unsigned completed_new[PARTS];

// Follow one partition's runs and check every end
task track(int unsigned p);
  bit in_run = 0;
  bit quiesce_q = 0;
  blh_top_run run;
  blh_top_done_t done;
  while (tracking) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[p] && !quiesce_q) begin
      in_run = 1;
      run_starts[p]++;
      run = (table_version[p] > 0 && next_runs[p] != null) ? next_runs[p] : random_runs[p];
      env.arm(run, 0);
    end
    quiesce_q = env.part_vif.quiesce_req[p];
    if (env.sm.take_done(p, done)) begin
      int unsigned expected_result = MODEL_PASS;
      if (in_run) expected_result = run.model.result;
      if (done.result == MODEL_ABORTED) begin
        aborted[p]++;
      end else if (done.result == MODEL_BUDGET) begin
        budget_ends[p]++;
      end else if (in_run && done.result == expected_result) begin
        completed[p]++;
        if (run == next_runs[p]) completed_new[p]++;
        env.wait_released(p);
        env.scoreboard.check_complete(p);
      end else begin
        blh_top_log::error($sformatf(
                           "partition %0d: run ended with %0d, expected %0d%s",
                           p,
                           done.result,
                           expected_result,
                           in_run ? "" : " (no run had started)"
                           ));
      end
      if (in_run) env.disarm(p);
      env.part_vif.cfg_stop[p] = 1'b0;
      in_run = 0;
    end
  end
endtask

// Abort partition p between the launch and capture pulses of a window
task abort_between_pulses(int unsigned p, output bit done_abort);
  int unsigned waited = 0;
  longint unsigned start;
  done_abort = 0;
  env.sm.request(p);
  while (waited < 200000) begin
    env.wait_cycles(1);
    waited++;
    if (env.part_vif.clamp[p] && !env.part_vif.scan_en[p] && env.part_vif.edge_strobe[p][0] &&
        env.part_vif.capture_edge[p]) begin
      break;
    end
  end
  if (waited >= 200000) begin
    blh_top_log::error($sformatf("partition %0d: no launch pulse to abort after", p));
    return;
  end

  // Raise the abort in the cycle after the launch pulse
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
  blh_top_log::info(
      $sformatf(
      "partition %0d: abort after launch, clamp and reset in %0d cycles", p, env.cycle() - start));
  if (env.cycle() - start > 64) begin
    blh_top_log::error(
        $sformatf(
        "partition %0d: clamp and reset %0d cycles after the abort", p, env.cycle() - start));
  end
  done_abort = 1;
endtask

// APB and TAP write HOLD_LIMIT with the APB write swept across the TAP's
task apb_tap_same_register();
  int unsigned winners[$];
  int unsigned switches = 0;
  bit [31:0] word;
  env.tap.reset();
  for (int unsigned delay = 0; delay < 24; delay += (delay < 8) ? 1 : 4) begin
    bit [31:0] apb_value = 32'hA000_0000 | delay;
    bit [31:0] tap_value = 32'hB000_0000 | delay;
    fork
      env.tap.write(blh_top_regs::HOLD_LIMIT, tap_value);
      begin
        bit [31:0] unused;
        bit error;
        @(env.tap.update_done);
        env.wait_cycles(delay);
        env.apb.transfer(1, blh_top_regs::HOLD_LIMIT, apb_value, 4'hF, unused, error, 0);
        if (error) blh_top_log::error("APB write of HOLD_LIMIT refused");
      end
    join
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    if (word == tap_value) winners.push_back(1);
    else if (word == apb_value) winners.push_back(0);
    else
      blh_top_log::error($sformatf(
                         "HOLD_LIMIT %h after APB %h and TAP %h", word, apb_value, tap_value));
  end
  env.tap.stop();
  foreach (winners[i]) if (i > 0 && winners[i] != winners[i-1]) switches++;
  blh_top_log::info($sformatf(
                    "APB and TAP on HOLD_LIMIT: last writer per delay %p (1 is TAP)", winners));
  if (winners.size() > 0 && (winners[0] != 1 || switches != 1)) begin
    blh_top_log::error("APB against TAP on one register does not switch once from TAP to APB");
  end
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
endtask

task invariants_random();
  int unsigned parts[$];
  int unsigned sum_cost = 0;
  int unsigned max_cost = 0;
  int unsigned budget;
  int unsigned table_part;
  int unsigned abort_part;
  int unsigned budget_part;
  bit budget_step_done = 0;
  bit abort_step_done = 0;
  bit table_step_done = 0;
  bit [31:0] word;
  bit aborted_once;

  // Choose partitions and runs
  if (PARTS > 4) parts = '{1, 2, 3, 6, 9, 14};
  else parts = '{1, 2, 3};
  table_part = parts[0];
  abort_part = parts[1];
  budget_part = parts[2];
  env.apb.strict_waits = 0;
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    int unsigned cost = 1 + $urandom % 6;
    blh_top_run  run = generic_run(p, 1 + $urandom % 2, 1, 3, 3 + $urandom % 4);
    if (p == abort_part) begin
      run.cfg.pulses[0] = 2;
      run.cfg.ratio_code[0] = 2;
      run.cfg.divider = 4;
      foreach (run.entries[k]) run.entries[k].patterns = 6;
    end
    if (p == table_part) foreach (run.entries[k]) run.entries[k].patterns = 4;
    if (p == budget_part) begin
      // Keep every domain at 1:1, so the abort exit cannot split a shift between domains
      for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.ratio_code[d] = 0;
      run.cfg.divider = 2;
      foreach (run.entries[k]) run.entries[k].patterns = 8;
      cost = 2 + $urandom % 5;
    end
    run.compute();
    random_runs[p] = run;
    env.program_config(run);
    env.program_table(run);
    env.apb.write(blh_top_regs::part_cost(p), (($urandom % 4) << 8) | cost);
    env.scoreboard.cost[p] = cost;
    sum_cost += cost;
    if (cost > max_cost) max_cost = cost;
  end
  budget = max_cost + $urandom % (sum_cost - max_cost + 1);
  env.apb.write(blh_top_regs::BUDGET, budget);
  env.scoreboard.budget_write(budget);
  env.scoreboard.budget_check = 1;
  blh_top_log::info($sformatf("partitions %p, costs sum %0d, budget %0d", parts, sum_cost, budget));

  // Same register from APB and TAP, with no other APB traffic to shift the timing
  apb_tap_same_register();

  // Track every partition
  tracking = 1;
  foreach (parts[i]) begin
    automatic int unsigned p = parts[i];
    fork
      track(p);
    join_none
  end

  // Request everything from mixed sources, the last partition also from the timer
  env.apb.write(blh_top_regs::PERIODIC_MASK, 32'h1 << parts[parts.size()-1]);
  env.apb.write(blh_top_regs::TIMER_PERIOD, 3000);
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    if (p == abort_part) continue;
    case ($urandom % 3)
      0: env.sm.request(p);
      1: env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
      default: begin
        env.apb.write(blh_top_regs::KEYON_MASK, 32'h1 << p);
        env.apb.write(blh_top_regs::CMD_KEYON, 32'h1);
      end
    endcase
  end

  fork
    // Abort one partition between launch and capture
    begin
      abort_between_pulses(abort_part, aborted_once);
      abort_step_done = 1;
    end

    // Rewrite the table of a running partition; only its next run sees it
    begin
      blh_top_run changed;
      blh_generic_part_model clean;
      int unsigned waited = 0;
      while (!(env.part_vif.scan_en[table_part] && env.part_vif.quiesce_ack[table_part]) &&
             waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      changed = new(table_part);
      changed.cfg = random_runs[table_part].cfg;
      foreach (random_runs[table_part].entries[k]) begin
        changed.entries.push_back(random_runs[table_part].entries[k].copy());
      end
      changed.entries[0].golden ^= 64'h8000_0000_0000_0001;
      clean = new();
      changed.part = clean;
      changed.model = new(changed.cfg, changed.entries, changed.part, table_part);
      changed.model.run_bist();
      changed.expected_crc = changed.model.table_crc();
      env.write_entry(table_part, 0, changed.entries[0]);
      env.apb.write(blh_top_regs::window(table_part, blh_top_regs::EXPECTED_CRC),
                    changed.expected_crc);
      next_runs[table_part] = changed;
      table_version[table_part] = 1;
      blh_top_log::info($sformatf("partition %0d: table rewritten mid-run", table_part));
      table_step_done = 1;
    end

    // Lower the budget below a running partition's own cost (DR-02), after the
    // steps above, because every pending run above the new budget ends too
    begin
      int unsigned waited = 0;
      int unsigned value;
      wait (abort_step_done && table_step_done);
      env.sm.request(budget_part);
      while (!(env.part_vif.scan_en[budget_part] && env.part_vif.quiesce_ack[budget_part]) &&
             waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      value = env.scoreboard.cost[budget_part] - 1;

      // Every run above the new budget may leave through the abort exit
      foreach (parts[i]) begin
        if (env.scoreboard.cost[parts[i]] > value) env.part_vif.cfg_stop[parts[i]] = 1'b1;
      end
      env.apb.write(blh_top_regs::BUDGET, value);
      env.scoreboard.budget_write(value);
      blh_top_log::info(
          $sformatf(
          "partition %0d: budget lowered to %0d below its cost mid-run", budget_part, value));
      while (budget_ends[budget_part] == 0 && waited < 200000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.apb.write(blh_top_regs::BUDGET, sum_cost);
      env.scoreboard.budget_write(sum_cost);
      budget_step_done = 1;
    end

    // Random budget writes and aborts, once the budget step is over
    begin
      wait (budget_step_done);
      for (int unsigned step = 0; step < 6; step++) begin
        bit [31:0] counted;
        env.wait_cycles(400 + $urandom % 1200);
        env.apb.read(blh_top_regs::COUNTED, counted);
        if (counted[15:0] > counted[31:16]) begin
          blh_top_log::error(
              $sformatf("COUNTED %0d above the enforced budget %0d", counted[15:0], counted[31:16]
              ));
        end
        if ($urandom % 2) begin
          int unsigned value = max_cost / 2 + $urandom % (sum_cost + 1);
          env.apb.write(blh_top_regs::BUDGET, value);
          env.scoreboard.budget_write(value);
        end else begin
          int unsigned p = parts[2+$urandom%(parts.size()-2)];
          env.part_vif.cfg_stop[p] = 1'b1;
          if ($urandom % 2) begin
            env.sm.abort(p);
            env.scoreboard.note_abort(p);
          end else begin
            env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
            env.scoreboard.note_abort(p);
          end
        end
      end
      env.apb.write(blh_top_regs::BUDGET, sum_cost);
      env.scoreboard.budget_write(sum_cost);
    end
  join

  // Stop the timer, then run the rewritten table and request everything once more
  env.apb.write(blh_top_regs::TIMER_PERIOD, 0);
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    env.wait_cycles($urandom % 300);
    env.sm.request(p);
  end

  // Wait until nothing is pending or running
  for (int unsigned waited = 0; waited < 400; waited++) begin
    env.wait_cycles(1000);
    env.apb.read(blh_top_regs::RUNNING, word);
    if (word != 0) continue;
    env.apb.read(blh_top_regs::PENDING, word);
    if (word == 0) break;
  end
  blh_top_log::check("RUNNING at the end", word, 0);
  env.wait_cycles(200);
  tracking = 0;
  env.wait_cycles(4);

  // Check that the runs completed and the rewritten table failed its next run
  foreach (parts[i]) begin
    int unsigned p = parts[i];
    blh_top_log::info($sformatf(
                      "partition %0d: %0d runs started, %0d completed, %0d aborted, %0d budget ends",
                      p,
                      run_starts[p],
                      completed[p],
                      aborted[p],
                      budget_ends[p]
                      ));
    if (completed[p] == 0 && aborted[p] == 0 && budget_ends[p] == 0) begin
      blh_top_log::error($sformatf("partition %0d never ended a run", p));
    end
  end
  if (budget_ends[budget_part] == 0) begin
    blh_top_log::error(
        $sformatf("partition %0d: no BUDGET end after the budget fell below its cost", budget_part
        ));
  end
  if (completed_new[table_part] == 0) begin
    blh_top_log::error($sformatf(
                       "partition %0d: no run completed with the rewritten table", table_part));
  end
  if (!aborted_once || aborted[abort_part] == 0) begin
    blh_top_log::error("the abort between launch and capture gave no ABORTED end");
  end
  blh_top_log::info($sformatf(
                    "peak shift activity %0d, budget errors %0d",
                    env.scoreboard.peak_activity,
                    env.scoreboard.budget_errors
                    ));
  env.apb.strict_waits = 1;
endtask

`include "blh_top_sample.svh"
