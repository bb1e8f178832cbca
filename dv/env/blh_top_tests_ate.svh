// ATE compression tests, included in blh_top_tests

// ATE_OWNER of every group as last accepted
bit ate_owner_enable[];
int unsigned ate_owner_partition[];

// Run the test named by +TEST when it belongs here
task dispatch_ate(output bit handled);
  handled = 1;
  case (name)
    "ate_run": ate_run();
    "ate_abort": ate_abort();
    "ate_groups": ate_groups();
    "ate_concurrent": ate_concurrent();
    "ate_random": ate_random();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// ATE helpers
// ---------------------------------------------------------------------------

// Disable every group owner
task ate_owners_clear();
  ate_owner_enable = new[GROUPS];
  ate_owner_partition = new[GROUPS];
  for (int unsigned g = 0; g < GROUPS; g++) env.apb.write(blh_top_regs::ate_owner(g), 32'h0);
endtask

// Write one ATE_OWNER and check that it was refused or taken
task ate_owner_write(int unsigned group, int unsigned p, bit enable, bit refused = 0);
  bit [31:0] value = (enable ? 32'h100 : 32'h0) | 32'(p);
  bit [31:0] kept = (ate_owner_enable[group] ? 32'h100 : 32'h0) | 32'(ate_owner_partition[group]);
  string note = "";
  if (refused) note = ", refusal expected";
  blh_top_log::info($sformatf("ATE_OWNER[%0d] <= partition %0d enable %0d%s", group, p, enable, note
                    ));
  env.apb.write(blh_top_regs::ate_owner(group), value, refused);
  if (!refused) begin
    ate_owner_enable[group] = enable;
    ate_owner_partition[group] = p;
  end
  env.apb.read_check(blh_top_regs::ate_owner(group), refused ? kept : value, 32'h10F, $sformatf(
                     "ATE_OWNER[%0d]", group));
endtask

// Hand a run's groups to its partition
task ate_give_groups(blh_top_run run);
  for (int unsigned j = 0; j < run.cfg.ate_groups(); j++) begin
    ate_owner_write(run.cfg.ate_base + j, run.partition, 1);
  end
endtask

// Make an ATE run on a generic partition, not yet computed
function blh_top_run ate_make_run(
    int unsigned p, int unsigned base, int unsigned count_code, int unsigned intervals,
    int unsigned patterns, int unsigned length, int unsigned init_cycles, bit random_timing = 0);
  blh_top_run run = generic_run(p, intervals, patterns, patterns, length, random_timing);
  run.cfg.ate_mode = 1'b1;
  run.cfg.ate_base = base;
  run.cfg.ate_count_code = count_code;
  run.cfg.ate_init_cycles = init_cycles;
  foreach (run.entries[k]) run.entries[k].tp_en = 8'($urandom);
  return run;
endfunction

// Return the expected end of a run under the current owners
function int unsigned ate_outcome(blh_top_run run);
  return run.model.outcome(run.expected_crc, ate_owner_enable, ate_owner_partition);
endfunction

// Queue a run's input words on its own groups and clear their output
function void ate_queue(blh_top_run run);
  int unsigned count = run.cfg.ate_groups();
  for (int unsigned j = 0; j < count; j++) begin
    int unsigned g = run.cfg.ate_base + j;
    env.ate.drop_input(g);
    env.ate.out_beats[g].delete();
    env.ate.in_taken[g] = 0;
  end
  foreach (run.ate_stream[i]) begin
    for (int unsigned j = 0; j < count; j++) begin
      env.ate.in_beats[run.cfg.ate_base+j].push_back(run.ate_stream[i][8*j+:8]);
    end
  end
endfunction

// Count the output words of a run's groups so far
function int unsigned ate_words_out(blh_top_run run);
  blh_ate_word_t words[$];
  env.ate.output_words(run.cfg.ate_base, run.cfg.ate_groups(), words);
  return words.size();
endfunction

// Arm the checkers for a programmed run and request it
task ate_start(blh_top_run run, string what);
  blh_top_log::info($sformatf(
                    "%s: partition %0d, %0d groups from %0d, length %0d, divider %0d, %0d init cycles, %0d patterns, %0d input words, %0d output words",
                    what,
                    run.partition,
                    run.cfg.ate_groups(),
                    run.cfg.ate_base,
                    run.cfg.chain_length,
                    run.cfg.divider,
                    run.cfg.ate_init_cycles,
                    run.total_patterns(),
                    run.ate_stream.size(),
                    run.model.ate_out.size()
                    ));
  ate_queue(run);
  env.arm(run, 0);
  env.sm.request(run.partition);
endtask

// Compare the input beats taken and the output words with the model. For an
// aborted run only the words that came out are compared.
function void ate_check_words(blh_top_run run, string what, bit aborted = 0);
  blh_ate_word_t words[$];
  int unsigned wrong = 0;
  int unsigned unknown = 0;
  int unsigned count = run.cfg.ate_groups();
  for (int unsigned j = 0; j < count && !aborted; j++) begin
    blh_top_log::check($sformatf("%s: group %0d input beats taken", what, run.cfg.ate_base + j),
                       env.ate.in_taken[run.cfg.ate_base+j], run.ate_stream.size());
  end
  env.ate.output_words(run.cfg.ate_base, count, words);
  if (!aborted || words.size() > run.model.ate_out.size()) begin
    blh_top_log::check({what, ": output words"}, words.size(), run.model.ate_out.size());
  end
  foreach (run.model.ate_out[i]) begin
    blh_model_ate_out_t item = run.model.ate_out[i];
    if (i >= words.size()) break;
    if (item.unknown != '0) unknown++;
    if (((words[i] ^ item.word) & ~item.unknown) != '0) begin
      wrong++;
      if (wrong <= 4) begin
        blh_top_log::error($sformatf(
                           "%s: output word %0d (pattern %0d shift %0d) %h, model %h, unknown bits %h",
                           what,
                           i,
                           item.pattern,
                           item.shift,
                           words[i],
                           item.word,
                           item.unknown
                           ));
      end
    end
  end
  blh_top_log::info($sformatf(
                    "%s: %0d output words checked, %0d with unknown bits, %0d wrong",
                    what,
                    words.size(),
                    unknown,
                    wrong
                    ));
endfunction

// Wait for the end of a started run and check its words and outcome
task ate_finish(blh_top_run run, int unsigned result, string what, int unsigned limit = 400000);
  blh_top_done_t done;
  bit seen;
  int unsigned p = run.partition;
  env.wait_done(p, limit, done, seen);
  if (seen) begin
    blh_top_log::check($sformatf("%s: sm_result", what), done.result, result);
    env.wait_released(p);
    env.scoreboard.check_complete(p);
  end
  env.disarm(p);

  // Let the last output beats leave the fabric
  for (int unsigned waited = 0; waited < 2000; waited++) begin
    if (ate_words_out(run) >= run.model.ate_out.size()) break;
    env.wait_cycles(1);
  end
  env.wait_cycles(20);
  ate_check_words(run, what);
  env.check_outcome(run, result, 0);
endtask

// Request a run that the snapshot must refuse, and check that it ends with CONFIG
task ate_refused_run(blh_top_run run, string what);
  blh_top_done_t done;
  bit seen;
  int unsigned result = ate_outcome(run);
  blh_top_log::check({what, ": model outcome"}, result, MODEL_CONFIG);
  blh_top_log::info($sformatf(
                    "%s: partition %0d asks for %0d groups from %0d",
                    what,
                    run.partition,
                    run.cfg.ate_groups(),
                    run.cfg.ate_base
                    ));
  env.sm.request(run.partition);
  env.wait_done(run.partition, 4000, done, seen);
  if (seen) blh_top_log::check({what, ": sm_result"}, done.result, result);
  env.check_outcome(run, result, 0);
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Abort ATE runs with input queued, then run the same groups again
task ate_abort();
  int unsigned base = (GROUPS > 1) ? 2 : 0;
  int unsigned count_code = (GROUPS > 1) ? 1 : 0;
  program_globals();
  ate_owners_clear();

  // Abort from the safety manager, then rerun on the same partition
  ate_abort_case(1, GENERIC_PART, GENERIC_PART, base, count_code);

  // Abort by CMD_ABORT, then hand the groups to another partition
  ate_abort_case(0, GENERIC_PART, 2, 0, 0);
endtask

task ate_abort_case(bit from_sm, int unsigned p, int unsigned next_p, int unsigned base,
                    int unsigned count_code);
  blh_top_run run;
  blh_top_run next;
  blh_top_done_t done;
  bit seen;
  int unsigned taken;
  int unsigned waited;
  int unsigned out_at_abort;
  int unsigned words_out;
  string how = from_sm ? "sm_abort" : "CMD_ABORT";

  // Program a run that is long enough to abort in mid-stream
  run = ate_make_run(p, base, count_code, 1, 6, 6, 2);
  run.compute();
  ate_give_groups(run);
  env.program_config(run);
  env.program_table(run);
  blh_top_log::check({how, " run: model outcome"}, ate_outcome(run), MODEL_PASS);

  // Start it with input always offered
  env.ate.valid_percent = 100;
  env.ate.ready_percent = 70;
  ate_start(run, {how, " run"});

  // Wait for the second pattern's response to start coming out
  waited = 0;
  words_out = 0;
  while (words_out < run.cfg.chain_length + 2 && waited < 100000) begin
    env.wait_cycles(1);
    words_out = ate_words_out(run);
    waited++;
  end
  if (waited >= 100000) begin
    blh_top_log::error({how, " run: no output words before the abort"});
  end

  // Stall the output so that input beats pile up in the fabric and the slice
  env.ate.ready_percent = 0;

  // Starve the other owned groups, so the groups hold unequal queues at the abort
  for (int unsigned j = 1; j < run.cfg.ate_groups(); j++) env.ate.drop_input(base + j);
  env.wait_cycles(150);
  taken = env.ate.in_taken[base];
  env.wait_cycles(50);
  words_out = ate_words_out(run);
  blh_top_log::check({how, " run: input beats taken while the output is stalled"},
                     env.ate.in_taken[base] - taken, 0);
  blh_top_log::info($sformatf(
                    "%s run: %0d of %0d input beats taken on group %0d and %0d on group %0d, %0d shifts at the partition, %0d output words",
                    how,
                    env.ate.in_taken[base],
                    run.ate_stream.size(),
                    base,
                    env.ate.in_taken[base+run.cfg.ate_groups()-1],
                    base + run.cfg.ate_groups() - 1,
                    env.scoreboard.shift_index[p],
                    words_out
                    ));
  if (env.ate.in_taken[base] >= run.ate_stream.size()) begin
    blh_top_log::error({how, " run: the whole stream was taken before the abort"});
  end

  // Abort with input still offered
  out_at_abort = ate_words_out(run);
  env.part_vif.cfg_stop[p] = 1'b1;
  if (from_sm) begin
    env.sm.abort(p);
    env.scoreboard.note_abort(p);
  end else begin
    env.apb.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
    env.scoreboard.note_abort(p);
  end

  // Keep offering input until the exit requests the partition reset. Stop
  // there, because the specification leaves open what becomes of a beat that
  // transfers after the run has ended.
  waited = 0;
  while (!env.part_vif.reset_req[p] && waited < 2000) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 2000) blh_top_log::error({how, " run: no reset request after the abort"});
  for (int unsigned j = 0; j < run.cfg.ate_groups(); j++) env.ate.drop_input(base + j);
  env.ate.ready_percent = 100;
  env.wait_done(p, 20000, done, seen);
  if (seen) blh_top_log::check({how, " run: sm_result"}, done.result, MODEL_ABORTED);
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_outcome(run, MODEL_ABORTED, 0);
  env.wait_cycles(100);
  words_out = ate_words_out(run);
  blh_top_log::info($sformatf(
                    "%s run: %0d input beats taken in all, %0d output words, %0d of them after the abort",
                    how,
                    env.ate.in_taken[base],
                    words_out,
                    words_out - out_at_abort
                    ));
  ate_check_words(run, {how, " run"}, 1);

  // Run the same groups again from a fresh stream
  next = ate_make_run(next_p, base, count_code, 2, 2, 5, 3);
  next.compute();
  if (next_p != p) ate_give_groups(next);
  env.program_config(next);
  env.program_table(next);
  env.ate.valid_percent = 70;
  env.ate.ready_percent = 70;
  ate_start(next, {"run after the ", how});
  ate_finish(next, ate_outcome(next), {"run after the ", how});
endtask

// Runs on 1, 2 and 4 aligned groups, the lanes folded to the owned width
task ate_groups();
  int unsigned parts[$];
  int unsigned bases[$];
  int unsigned count_codes[$];
  int unsigned longest;
  program_globals();
  ate_owners_clear();

  // Partition, base group and count code of each run
  if (GROUPS > 1) begin
    parts = '{1, 2, 3, 1, 2, 5, 9};
    bases = '{0, 3, 2, 0, 0, 1, 2};
    count_codes = '{0, 0, 1, 1, 2, 0, 1};
  end else begin
    parts = '{1, 3, 2};
    bases = '{0, 0, 0};
    count_codes = '{0, 0, 0};
  end
  longest = parts.size() - 1;

  foreach (parts[i]) begin
    blh_top_run run;
    string what;

    // End with the longest chains and the most init cycles
    if (i == longest) begin
      run = ate_make_run(parts[i], bases[i], count_codes[i], 1, 2, blh_build_pkg::MAX_CHAIN_LEN, 15,
                         1);
    end else begin
      run =
          ate_make_run(parts[i], bases[i], count_codes[i], 2, 2, 3 + $urandom % 6, $urandom % 5, 1);
    end
    run.compute();
    what = $sformatf(
        "run %0d (%0d lanes folded to %0d bits)",
        i,
        blh_build_pkg::NUM_CHANNELS,
        run.cfg.ate_width()
    );

    // Owners change only between runs
    ate_owners_clear();
    ate_give_groups(run);
    env.program_config(run);
    env.program_table(run);
    env.check_programmed(run);
    blh_top_log::check({what, ": model outcome"}, ate_outcome(run), MODEL_PASS);
    ate_start(run, what);
    ate_finish(run, ate_outcome(run), what);
  end
endtask

// Two ATE partitions on disjoint groups beside BIST runs, and refused requests
task ate_concurrent();
  blh_top_run ate_runs[$];
  blh_top_run bist_runs[$];
  blh_top_run refused[$];
  blh_top_run late_bist;
  blh_top_run unowned;
  int unsigned waited;
  bit [31:0] word;
  program_globals();
  ate_owners_clear();
  env.apb.strict_waits  = 0;
  env.ate.valid_percent = 60;
  env.ate.ready_percent = 60;

  // Choose the runs
  if (GROUPS > 1) begin
    ate_runs.push_back(ate_make_run(1, 0, 1, 3, 5, 10, 3));
    ate_runs.push_back(ate_make_run(2, 3, 0, 3, 5, 8, 2));
    bist_runs.push_back(generic_run(3, 2, 2, 3, 6));
    bist_runs.push_back(generic_run(4, 2, 2, 3, 5));
    refused.push_back(ate_make_run(5, 0, 0, 1, 1, 4, 1));
    refused.push_back(ate_make_run(6, 2, 0, 1, 1, 4, 1));
    refused.push_back(ate_make_run(7, 2, 1, 1, 1, 4, 1));
  end else begin
    ate_runs.push_back(ate_make_run(1, 0, 0, 3, 6, 10, 3));
    bist_runs.push_back(generic_run(2, 2, 2, 3, 6));
    refused.push_back(ate_make_run(3, 0, 0, 1, 1, 4, 1));
    late_bist = generic_run(3, 2, 2, 3, 5);
  end

  // Program everything before the runs start
  foreach (ate_runs[i]) begin
    ate_runs[i].compute();
    ate_give_groups(ate_runs[i]);
    env.program_config(ate_runs[i]);
    env.program_table(ate_runs[i]);
    blh_top_log::check($sformatf("ATE run %0d: model outcome", i), ate_outcome(ate_runs[i]),
                       MODEL_PASS);
  end
  foreach (bist_runs[i]) begin
    bist_runs[i].compute();
    env.program_config(bist_runs[i]);
    env.program_table(bist_runs[i]);
  end
  foreach (refused[i]) begin
    refused[i].compute();
    env.program_config(refused[i]);
    env.program_table(refused[i]);
  end

  fork
    // ATE runs on disjoint groups
    begin
      foreach (ate_runs[i]) ate_start(ate_runs[i], $sformatf("ATE run %0d", i));
      foreach (ate_runs[i]) begin
        automatic int unsigned index = i;
        fork
          ate_finish(ate_runs[index], MODEL_PASS, $sformatf("ATE run %0d", index));
        join_none
      end
      wait fork;
    end

    // BIST runs on the other partitions
    begin
      foreach (bist_runs[i]) begin
        automatic int unsigned index = i;
        fork
          env.run_and_check(bist_runs[index]);
        join_none
      end
      wait fork;
    end

    // Owner writes and conflicting requests while the first ATE run shifts
    begin
      int unsigned owner_p = ate_runs[0].partition;
      int unsigned other_p = bist_runs[0].partition;
      waited = 0;
      while (!(env.part_vif.scan_en[owner_p] && env.part_vif.quiesce_ack[owner_p]) &&
             waited < 100000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.apb.read(blh_top_regs::RUNNING, word);
      blh_top_log::info($sformatf("RUNNING %h during the owner writes", word));
      if (!word[owner_p]) blh_top_log::error("first ATE run not running at the owner writes");

      // Replace or disable the owner of a running partition's group
      ate_owner_write(0, refused[0].partition, 1, 1);
      ate_owner_write(0, owner_p, 0, 1);

      // Name a running partition, with and without the enable bit
      if (GROUPS > 1) begin
        ate_owner_write(2, other_p, 1, 1);
        ate_owner_write(2, other_p, 0, 1);
        ate_owner_write(2, 7, 1);
      end else begin
        ate_owner_write(0, other_p, 0, 1);
      end

      // Requests naming a group of another partition or one it does not own
      foreach (refused[i]) ate_refused_run(refused[i], $sformatf("refused request %0d", i));
      env.apb.read(blh_top_regs::RUNNING, word);
      if (!word[owner_p]) blh_top_log::info("first ATE run ended before the last refused request");

      // Run BIST on the refused partition beside the ATE run
      if (late_bist != null) begin
        late_bist.compute();
        env.program_config(late_bist);
        env.program_table(late_bist);
        env.run_and_check(late_bist);
      end
    end
  join

  // With every run over, the owner writes are taken again
  ate_owner_write(0, refused[0].partition, 1);
  for (int unsigned g = 0; g < GROUPS; g++) ate_owner_write(g, 0, 0);

  // A group that names the partition but is not enabled is not owned
  unowned = ate_make_run(PARTS - 1, GROUPS - 1, 0, 1, 1, 4, 1);
  unowned.compute();
  env.program_config(unowned);
  env.program_table(unowned);
  ate_owner_write(GROUPS - 1, PARTS - 1, 0);
  ate_refused_run(unowned, "request on a disabled group");
  ate_owner_write(GROUPS - 1, 0, 0);
  env.apb.strict_waits = 1;
endtask

// Random valid and ready with long stalls, X sources masked and unmasked
task ate_random();
  int unsigned seeds[3] = '{32'h5eed_a7e1, 32'h0000_b10e, 32'h00c0_ffee};
  program_globals();
  ate_owners_clear();
  foreach (seeds[i]) ate_random_run(seeds[i], i);
  env.ate.valid_percent = 70;
  env.ate.ready_percent = 70;
endtask

task ate_random_run(int unsigned seed, int unsigned index);
  process thread;
  blh_top_run run;
  blh_generic_part_model part;
  int unsigned x_sources[$];
  int unsigned count_code;
  int unsigned base;
  int unsigned unmasked_x_words = 0;
  int unsigned masked_x_words = 0;
  bit stalling = 1;
  string what = $sformatf("random run %0d (seed %h)", index, seed);

  // Fix the stimulus by the seed
  thread = process::self();
  thread.srandom(seed);
  if (GROUPS > 1) begin
    count_code = (index < 2) ? 2 - index : 0;
    base = (1 << count_code) * ($urandom % (GROUPS >> count_code));
  end else begin
    count_code = 0;
    base = 0;
  end
  run = ate_make_run(1 + index, base, count_code, 3, 2 + $urandom % 2, 4 + $urandom % 8,
                     $urandom % 8, 1);

  // One pulse per domain keeps each X at position 0 of its own chain
  for (int unsigned d = 0; d < DOMAINS; d++) run.cfg.pulses[d] = 1;
  part = new();
  while (x_sources.size() < 2) begin
    int unsigned chain = $urandom % CHAINS;
    if (x_sources.size() == 0 || x_sources[0] != chain) x_sources.push_back(chain);
  end
  foreach (x_sources[i]) begin
    part.add_x_source(x_sources[i]);
    run.x_chains[x_sources[i]] = 1'b1;
  end
  run.part = part;
  run.compute();

  // Mask the X sources in every other unload, the final unload masked on the first seed
  foreach (run.ate_patterns[g]) begin
    foreach (x_sources[i]) run.ate_patterns[g].unload_mask[x_sources[i]] = g % 2;
  end
  foreach (x_sources[i]) run.ate_final_mask[x_sources[i]] = (index == 0);
  run.model.ate_stream(run.ate_patterns, run.ate_final_mask, run.ate_stream);
  run.model.run_ate(run.ate_patterns, run.ate_final_mask);

  // Words of a masked unload are fully known, words of an unmasked one carry X
  foreach (run.model.ate_out[i]) begin
    blh_model_ate_out_t item = run.model.ate_out[i];
    int unsigned response = item.pattern + 1;
    bit masked = (response < run.ate_patterns.size()) ? (response % 2 == 1) : (index == 0);
    if (masked) begin
      masked_x_words++;
      if (item.unknown != '0) begin
        blh_top_log::error(
            $sformatf(
            "%s: model word %0d has unknown bits %h under a mask of every X", what, i, item.unknown
            ));
      end
    end else if (item.unknown != '0) begin
      unmasked_x_words++;
    end
  end
  blh_top_log::info($sformatf(
                    "%s: X sources %p, %0d words under masked X, %0d words carrying X",
                    what,
                    x_sources,
                    masked_x_words,
                    unmasked_x_words
                    ));
  if (unmasked_x_words == 0) blh_top_log::error({what, ": no output word carries an X"});

  ate_owners_clear();
  ate_give_groups(run);
  env.program_config(run);
  env.program_table(run);
  blh_top_log::check({what, ": model outcome"}, ate_outcome(run), MODEL_PASS);

  // Stall one side at a time for long stretches until the run's exit
  fork
    while (stalling && !env.part_vif.reset_req[run.partition]) begin
      int unsigned span = 50 + $urandom % 250;
      case ($urandom % 3)
        0: begin
          env.ate.valid_percent = 0;
          env.ate.ready_percent = 30 + $urandom % 70;
        end
        1: begin
          env.ate.valid_percent = 30 + $urandom % 70;
          env.ate.ready_percent = 0;
        end
        default: begin
          env.ate.valid_percent = 10 + $urandom % 90;
          env.ate.ready_percent = 10 + $urandom % 90;
        end
      endcase
      for (int unsigned t = 0; t < span && stalling; t++) env.wait_cycles(1);
    end
    env.ate.valid_percent = 70;
    env.ate.ready_percent = 70;
  join_none
  ate_start(run, what);
  ate_finish(run, MODEL_PASS, what);
  stalling = 0;
  env.wait_cycles(1);
endtask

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
