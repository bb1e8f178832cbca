// ATE output words queued across an abort, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_ate_queued(output bit handled);
  handled = 1;
  case (name)
    "ate_queued_owner": ate_queued_owner();
    "ate_queued_short": ate_queued_short();
    "ate_queued_groups": ate_queued_groups();
    default: handled = 0;
  endcase
endtask

// Cycles without a shift pulse or an input beat that count as a stalled run
localparam int unsigned QUEUED_QUIET = 300;
// Cycles that a run of these tests may take from its request to sm_done
localparam int unsigned QUEUED_RUN_LIMIT = 40000;

// Output room of one slice, from the window table of the specification
function int unsigned queued_depth();
  return 2 ** $clog2(blh_pkg::FABRIC_ROUND_TRIP + 2);
endfunction

// Make a one-group ATE run with the given pattern count of every interval
function blh_top_run queued_make_run(int unsigned p, int unsigned base, int unsigned length,
                                     int unsigned divider, int unsigned patterns[$]);
  blh_top_run run = ate_make_run(p, base, 0, patterns.size(), 1, length, 2);
  run.cfg.divider = divider;
  foreach (patterns[k]) run.entries[k].patterns = patterns[k];
  run.compute();
  return run;
endfunction

// Program a run and check that the model expects it to pass
task queued_program(blh_top_run run, string what);
  env.program_config(run);
  env.program_table(run);
  env.check_programmed(run);
  blh_top_log::check({what, ": model outcome"}, ate_outcome(run), MODEL_PASS);
endtask

// Forget the output beats of every group
function void queued_clear_output();
  for (int unsigned g = 0; g < GROUPS; g++) env.ate.out_beats[g].delete();
endfunction

// Wait until a started run holds output valid against a low ready, with no
// shift pulse and no input beat for QUEUED_QUIET cycles
task queued_wait_stall(blh_top_run run, string what, output bit stalled);
  int unsigned p = run.partition;
  int unsigned group = run.cfg.ate_base;
  int unsigned shifts = env.scoreboard.shift_index[p];
  int unsigned taken = env.ate.in_taken[group];
  int unsigned quiet = 0;
  stalled = 0;
  for (int unsigned waited = 0; waited < QUEUED_RUN_LIMIT; waited++) begin
    env.wait_cycles(1);
    if (env.scoreboard.shift_index[p] != shifts || env.ate.in_taken[group] != taken) begin
      shifts = env.scoreboard.shift_index[p];
      taken  = env.ate.in_taken[group];
      quiet  = 0;
    end else if (shifts > 0 && env.ate.vif.out_valid[group] && !env.ate.vif.out_ready[group]) begin
      quiet++;
    end
    if (quiet >= QUEUED_QUIET) begin
      stalled = 1;
      blh_top_log::info($sformatf(
                        "%s: stalled in cycle %0d after %0d shift pulses and %0d input beats",
                        what,
                        env.cycle(),
                        shifts,
                        taken
                        ));
      return;
    end
  end
  blh_top_log::error($sformatf("%s: no stall within %0d cycles", what, QUEUED_RUN_LIMIT));
endtask

// Abort a stalled run from the safety manager and check its ABORTED end
task queued_abort(blh_top_run run, string what);
  blh_top_done_t done;
  bit seen;
  int unsigned p = run.partition;
  int unsigned waited = 0;

  // Abort with input still offered, and stop offering it at the exit's reset
  // request, because a beat taken after the run has ended is not specified
  blh_top_log::info($sformatf("%s: sm_abort[%0d] in cycle %0d", what, p, env.cycle()));
  env.part_vif.cfg_stop[p] = 1'b1;
  env.sm.abort(p);
  env.scoreboard.note_abort(p);
  while (!env.part_vif.reset_req[p] && waited < 2000) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 2000) blh_top_log::error({what, ": no reset request after the abort"});
  env.ate.drop_input(run.cfg.ate_base);

  // Check the end
  env.wait_done(p, 20000, done, seen);
  if (seen) begin
    blh_top_log::info($sformatf("%s: sm_done in cycle %0d", what, done.cycle));
    blh_top_log::check({what, ": sm_result"}, done.result, MODEL_ABORTED);
  end
  env.wait_released(p);
  env.disarm(p);
  env.part_vif.cfg_stop[p] = 1'b0;
  env.check_outcome(run, MODEL_ABORTED, 0);
endtask

// Words that a stalled run has produced: one per shift after its first load
function int unsigned queued_produced(blh_top_run run);
  int unsigned shifts = env.scoreboard.shift_index[run.partition];
  return (shifts > run.cfg.chain_length) ? shifts - run.cfg.chain_length : 0;
endfunction

// Compare the beats that an aborted one-group run left behind with the
// first words of its model output
function void queued_check_left(blh_top_run run, bit [7:0] beats[$], int unsigned expected,
                                string what);
  int unsigned wrong = 0;
  blh_top_log::check({what, ": words of the aborted run that left"}, beats.size(), expected);
  foreach (beats[i]) begin
    blh_model_ate_out_t item;
    if (i >= run.model.ate_out.size()) break;
    item = run.model.ate_out[i];
    if (((beats[i] ^ item.word[7:0]) & ~item.unknown[7:0]) != '0) begin
      wrong++;
      if (wrong <= 4) begin
        blh_top_log::error($sformatf(
                           "%s: left word %0d (pattern %0d shift %0d) %h, model %h",
                           what,
                           i,
                           item.pattern,
                           item.shift,
                           beats[i],
                           item.word[7:0]
                           ));
      end
    end
  end
  blh_top_log::info($sformatf(
                    "%s: %0d words of the aborted run left on group %0d, %0d wrong",
                    what,
                    beats.size(),
                    run.cfg.ate_base,
                    wrong
                    ));
endfunction

// Take output beats on every group until a group holds the given count, then
// a while longer to see that no further beat comes
task queued_drain(int unsigned group, int unsigned count, int unsigned ready_percent);
  env.ate.ready_percent = ready_percent;
  for (int unsigned waited = 0; waited < 4000; waited++) begin
    if (env.ate.out_beats[group].size() >= count) break;
    env.wait_cycles(1);
  end
  env.wait_cycles(200);
endtask

// Wait for the end of a started run that must pass. A run that has not ended
// within the limit is aborted, so that the test goes on to its later steps.
// The first beats_ahead beats of the run's group belong to an earlier run
// and are returned in ahead.
task queued_finish(blh_top_run run, string what, int unsigned beats_ahead,
                   output bit [7:0] ahead[$]);
  blh_top_done_t done;
  bit seen;
  bit [31:0] word;
  int unsigned p = run.partition;
  int unsigned group = run.cfg.ate_base;
  longint unsigned start = env.cycle();

  // Wait for sm_done
  env.wait_done(p, QUEUED_RUN_LIMIT, done, seen);
  if (seen) begin
    blh_top_log::info($sformatf(
                      "%s: sm_done in cycle %0d, %0d cycles after the wait began",
                      what,
                      done.cycle,
                      done.cycle - start
                      ));
    blh_top_log::check({what, ": sm_result"}, done.result, MODEL_PASS);
    env.wait_released(p);
    env.scoreboard.check_complete(p);
  end else begin
    blh_top_log::error($sformatf(
                       "%s: no end within %0d cycles, %0d shift pulses, %0d of %0d input beats taken, %0d beats out; aborting it",
                       what,
                       QUEUED_RUN_LIMIT,
                       env.scoreboard.shift_index[p],
                       env.ate.in_taken[group],
                       run.ate_stream.size(),
                       env.ate.out_beats[group].size()
                       ));
    env.part_vif.cfg_stop[p] = 1'b1;
    env.sm.abort(p);
    env.scoreboard.note_abort(p);
    for (int unsigned j = 0; j < run.cfg.ate_groups(); j++) env.ate.drop_input(group + j);
    env.wait_done(p, 20000, done, seen);
    env.wait_released(p);
    env.part_vif.cfg_stop[p] = 1'b0;
  end
  env.disarm(p);

  // Let the last output beats leave the fabric
  for (int unsigned waited = 0; waited < 4000; waited++) begin
    if (ate_words_out(run) >= run.model.ate_out.size() + beats_ahead) break;
    env.wait_cycles(1);
  end
  env.wait_cycles(50);

  // Split off the earlier run's beats, then check this run's words
  ahead.delete();
  for (int unsigned i = 0; i < beats_ahead && env.ate.out_beats[group].size() > 0; i++) begin
    ahead.push_back(env.ate.out_beats[group].pop_front());
  end
  ate_check_words(run, what);
  if (seen) env.check_outcome(run, MODEL_PASS, 0);
  env.apb.read(blh_top_regs::RUNNING, word);
  if (word[p]) blh_top_log::error($sformatf("%s: partition %0d still running", what, p));
endtask

// Run partition 3 on group 0 with output ready low, abort it with its words
// queued, and return how many it produced. With short_words above 0 the
// tester offers input only up to that many output-producing shifts, so the
// run waits for input with fewer words queued than the output room.
task queued_abort_producer(blh_top_run run, string what, int unsigned short_words,
                           output int unsigned produced);
  bit stalled;
  int unsigned length = run.cfg.chain_length;
  int unsigned offered = run.ate_stream.size();

  // Start with input in every cycle and output held back
  queued_clear_output();
  env.ate.valid_percent = 100;
  env.ate.ready_percent = 0;
  if (short_words == 0) begin
    ate_start(run, what);
  end else begin
    // Offer the first pattern and the start of the second
    offered = 2 * run.cfg.ate_init_cycles + length + run.cfg.ate_mask_words() + short_words;
    ate_queue(run);
    while (env.ate.in_beats[run.cfg.ate_base].size() > offered) begin
      void'(env.ate.in_beats[run.cfg.ate_base].pop_back());
    end
    blh_top_log::info($sformatf(
                      "%s: partition %0d, length %0d, divider %0d, %0d patterns, %0d of %0d input words offered",
                      what,
                      run.partition,
                      length,
                      run.cfg.divider,
                      run.total_patterns(),
                      offered,
                      run.ate_stream.size()
                      ));
    env.arm(run, 0);
    env.sm.request(run.partition);
  end

  // Find the stall at the ports
  queued_wait_stall(run, what, stalled);
  produced = queued_produced(run);
  blh_top_log::info($sformatf(
                    "%s: %0d words produced and queued, output room %0d, %0d output beats taken",
                    what,
                    produced,
                    queued_depth(),
                    env.ate.out_beats[run.cfg.ate_base].size()
                    ));
  blh_top_log::check({what, ": output beats taken while ready is low"},
                     env.ate.out_beats[run.cfg.ate_base].size(), 0);
  if (short_words > 0) begin
    blh_top_log::check({what, ": words produced when input ran out"}, produced, short_words);
    blh_top_log::check({what, ": input beats taken"}, env.ate.in_taken[run.cfg.ate_base], offered);
  end else begin
    blh_top_log::check({what, ": words produced when the output room ran out"}, produced,
                       queued_depth());
  end
  queued_abort(run, what);
  blh_top_log::check({what, ": output beats taken by the end"},
                     env.ate.out_beats[run.cfg.ate_base].size(), 0);
endtask

// A group passes to another partition while the words of its aborted run
// are still queued. short_words selects an abort with fewer words queued
// than the output room. The next owner's run has the given chain length and
// pattern count of every interval.
task ate_queued_case(int unsigned short_words, int unsigned next_length,
                     int unsigned next_patterns[$]);
  blh_top_run producer;
  blh_top_run next;
  bit [7:0] left[$];
  bit [7:0] ahead[$];
  int unsigned produced;
  int unsigned other = 2;
  int unsigned patterns[$];

  program_globals();
  ate_owners_clear();

  // Run partition 3 until it waits, then abort it
  blh_top_log::info("step 1: partition 3 on group 0, output held back");
  ate_owner_write(0, 3, 1);
  patterns = '{3, 3, 2};
  producer = queued_make_run(3, 0, 11, 4, patterns);
  queued_program(producer, "partition 3");
  queued_abort_producer(producer, "partition 3", short_words, produced);

  // Hand group 0 to the next owner and let the queued words leave
  blh_top_log::info(
      $sformatf("step 2: group 0 moves to partition %0d, %0d queued words leave", other, produced));
  ate_owner_write(0, other, 1);
  queued_drain(0, produced, 100);
  left = env.ate.out_beats[0];
  queued_check_left(producer, left, produced, "partition 3");

  // Run the next owner with output taken in 5% of cycles
  blh_top_log::info($sformatf(
                    "step 3: partition %0d on group 0, output taken in 5%% of cycles", other));
  next = queued_make_run(other, 0, next_length, 8, next_patterns);
  queued_program(next, $sformatf("partition %0d", other));
  queued_clear_output();
  env.ate.valid_percent = 100;
  env.ate.ready_percent = 5;
  ate_start(next, $sformatf("partition %0d", other));
  queued_finish(next, $sformatf("partition %0d", other), 0, ahead);
  ate_check_group_beats(next, $sformatf("partition %0d", other));
  env.check_counters();

  env.ate.valid_percent = 70;
  env.ate.ready_percent = 70;
endtask

// The aborted run waits for output room with a full queue
task ate_queued_owner();
  ate_queued_case(0, 5, '{3, 2});
endtask

// The abort comes with fewer words queued than the output room. The next
// owner's run produces more words than the room, so its output room runs out
// while the tester takes few beats.
task ate_queued_short();
  if (GROUPS > 1) ate_queued_case(8, 8, '{3, 3});
  else ate_queued_case(6, 7, '{2, 2});
endtask

// The aborted partition's next run uses another group while its old words
// wait on group 0. The small build has one group, so there the next run uses
// group 0 again and its words follow the old ones.
task ate_queued_groups();
  blh_top_run producer;
  blh_top_run second;
  blh_top_run next;
  bit [7:0] left[$];
  bit [7:0] ahead[$];
  int unsigned produced;
  int unsigned second_base = (GROUPS > 1) ? 1 : 0;
  int unsigned other = (GROUPS > 1) ? 5 : 2;
  int unsigned waited = 0;
  int unsigned patterns[$];
  longint unsigned old_left_at = 0;
  longint unsigned input_at = 0;
  longint unsigned shift_at = 0;
  bit watching = 1;

  program_globals();
  ate_owners_clear();

  // Run partition 3 on group 0 until it waits for room, then abort it
  blh_top_log::info("step 1: partition 3 on group 0, output held back");
  ate_owner_write(0, 3, 1);
  patterns = '{4};
  producer = queued_make_run(3, 0, 8, 8, patterns);
  queued_program(producer, "first run");
  queued_abort_producer(producer, "first run", 0, produced);

  // Start the second run of partition 3 with output still held back
  blh_top_log::info(
      $sformatf("step 2: partition 3 on group %0d, %0d old words on group 0", second_base, produced
      ));
  if (second_base != 0) ate_owner_write(second_base, 3, 1);
  patterns = '{7};
  second   = queued_make_run(3, second_base, 7, 8, patterns);
  queued_program(second, "second run");
  queued_clear_output();
  env.ate.valid_percent = 100;
  env.ate.ready_percent = 0;
  ate_start(second, "second run");

  // Note when the last old word leaves, the first input beat is accepted and
  // the first shift pulse comes
  if (second_base != 0) begin
    fork
      while (watching) begin
        env.wait_cycles(1);
        if (old_left_at == 0 && env.ate.out_beats[0].size() >= produced) old_left_at = env.cycle();
        if (input_at == 0 && env.ate.in_taken[second_base] > 0) input_at = env.cycle();
        if (shift_at == 0 && env.scoreboard.shift_index[3] > 0) shift_at = env.cycle();
      end
    join_none
  end

  // Take output on every group from scan entry, because the second run may
  // take no input until the old words have left
  while (!env.part_vif.scan_en[3] && waited < 4000) begin
    env.wait_cycles(1);
    waited++;
  end
  blh_top_log::info(
      $sformatf(
      "second run: output taken from cycle %0d, scan_en %0d", env.cycle(), env.part_vif.scan_en[3]
      ));
  env.ate.ready_percent = 60;
  queued_finish(second, "second run", (second_base == 0) ? produced : 0, ahead);
  watching = 0;

  // Check that the second run did not shift while an old word waited. Its
  // groups may accept input beats earlier, because only a step takes a beat
  // from the queue, and the steps that fill the generator are not seen at the
  // ports.
  if (second_base != 0) begin
    blh_top_log::info($sformatf(
                      "second run: last old word left in cycle %0d, first input beat accepted in cycle %0d, first shift pulse in cycle %0d",
                      old_left_at,
                      input_at,
                      shift_at
                      ));
    if (old_left_at == 0 || shift_at == 0 || shift_at <= old_left_at) begin
      blh_top_log::error("second run: first shift pulse not after the last old word left group 0");
    end
  end
  if (second_base == 0) left = ahead;
  else left = env.ate.out_beats[0];
  queued_check_left(producer, left, produced, "first run");
  for (int unsigned g = 0; g < GROUPS; g++) begin
    if (g != 0 && g != second_base && env.ate.out_beats[g].size() != 0) begin
      blh_top_log::error(
          $sformatf("second run: %0d beats on unused group %0d", env.ate.out_beats[g].size(), g));
    end
  end

  // Run another partition on group 0
  blh_top_log::info($sformatf("step 3: partition %0d on group 0", other));
  ate_owner_write(0, other, 1);
  patterns = '{3, 3};
  next = queued_make_run(other, 0, 6, 2, patterns);
  queued_program(next, $sformatf("partition %0d", other));
  queued_clear_output();
  env.ate.valid_percent = 70;
  env.ate.ready_percent = 70;
  ate_start(next, $sformatf("partition %0d", other));
  queued_finish(next, $sformatf("partition %0d", other), 0, ahead);
  ate_check_group_beats(next, $sformatf("partition %0d", other));
  env.check_counters();
endtask
