// ATE group ownership moves, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_ate_owner(output bit handled);
  handled = 1;
  case (name)
    "ate_owner_move": ate_owner_move();
    default: handled = 0;
  endcase
endtask

// Compare every beat of every group with the run's model words. A group
// that the run does not own must show no beat at all.
function void ate_check_group_beats(blh_top_run run, string what);
  int unsigned base = run.cfg.ate_base;
  int unsigned count = run.cfg.ate_groups();
  for (int unsigned g = 0; g < GROUPS; g++) begin
    int unsigned wrong = 0;
    int unsigned beats = env.ate.out_beats[g].size();

    // Check a group outside the run
    if (g < base || g >= base + count) begin
      if (beats != 0) begin
        blh_top_log::error($sformatf(
                           "%s: group %0d, not owned by partition %0d, delivered %0d output beats",
                           what,
                           g,
                           run.partition,
                           beats
                           ));
      end
      continue;
    end

    // Check an owned group beat by beat
    if (beats != run.model.ate_out.size()) begin
      blh_top_log::error($sformatf(
                         "%s: group %0d delivered %0d output beats, model %0d",
                         what,
                         g,
                         beats,
                         run.model.ate_out.size()
                         ));
    end
    foreach (run.model.ate_out[i]) begin
      bit [7:0] expected = run.model.ate_out[i].word[8*(g-base)+:8];
      bit [7:0] unknown = run.model.ate_out[i].unknown[8*(g-base)+:8];
      if (i >= beats) break;
      if (((env.ate.out_beats[g][i] ^ expected) & ~unknown) != '0) begin
        wrong++;
        if (wrong <= 4) begin
          blh_top_log::error($sformatf(
                             "%s: group %0d beat %0d (pattern %0d shift %0d) %h, model %h",
                             what,
                             g,
                             i,
                             run.model.ate_out[i].pattern,
                             run.model.ate_out[i].shift,
                             env.ate.out_beats[g][i],
                             expected
                             ));
        end
      end
    end
    blh_top_log::info($sformatf(
                      "%s: group %0d delivered %0d of %0d beats, %0d wrong",
                      what,
                      g,
                      beats,
                      run.model.ate_out.size(),
                      wrong
                      ));
  end
endfunction

// Program one ATE run, start it with the tester's ready rate and check it to the end
task ate_owner_step(blh_top_run run, string what, int unsigned ready_percent);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.check_programmed(run);
  blh_top_log::check({what, ": model outcome"}, ate_outcome(run), MODEL_PASS);
  for (int unsigned g = 0; g < GROUPS; g++) env.ate.out_beats[g].delete();
  env.ate.valid_percent = 100;
  env.ate.ready_percent = ready_percent;
  ate_start(run, what);
  ate_finish(run, MODEL_PASS, what);
  ate_check_group_beats(run, what);
  env.check_counters();
endtask

// A group passes from an idle partition that keeps its other groups to a
// second partition, and those other groups then pass to a third. The small
// build has one group, so there the one group passes along the same chain
// of partitions and no owner keeps a group beside the moved one.
task ate_owner_move();
  int unsigned first;
  int unsigned second;
  int unsigned third;
  int unsigned wide_code;
  int unsigned last_base;
  int unsigned last_code;
  blh_top_run  run;

  program_globals();
  ate_owners_clear();
  if (GROUPS > 1) begin
    first = 3;
    second = 5;
    third = 7;
    wide_code = 2;
    last_base = 2;
    last_code = 1;
  end else begin
    first = 3;
    second = 2;
    third = 1;
    wide_code = 0;
    last_base = 0;
    last_code = 0;
  end

  // Run the first partition on every group
  blh_top_log::info($sformatf("step 1: partition %0d on every group", first));
  for (int unsigned g = 0; g < GROUPS; g++) ate_owner_write(g, first, 1);
  run = ate_make_run(first, 0, wide_code, 1, 2, 6, 2);
  ate_owner_step(run, "step 1", 100);

  // Move group 0 to the second partition, which neither owner's run blocks.
  // Its 24 output words are more than the 16 words of a large-build skid buffer.
  blh_top_log::info($sformatf("step 2: group 0 moves to partition %0d", second));
  ate_owner_write(0, second, 1);
  run = ate_make_run(second, 0, 0, 1, 3, 8, 2);
  ate_owner_step(run, "step 2", 100);

  // Move the last groups to the third partition and take its output slowly
  blh_top_log::info($sformatf(
                    "step 3: groups %0d to %0d move to partition %0d, output taken in 5%% of cycles",
                    last_base,
                    last_base + (1 << last_code) - 1,
                    third
                    ));
  for (int unsigned j = 0; j < (1 << last_code); j++) ate_owner_write(last_base + j, third, 1);
  run = ate_make_run(third, last_base, last_code, 1, 5, 20, 2);
  ate_owner_step(run, "step 3", 5);

  env.ate.valid_percent = 70;
  env.ate.ready_percent = 70;
endtask
