// Clock controller settings, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_clock(output bit handled);
  handled = 1;
  case (name)
    "cov_configs": cov_configs();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// Run settings that the other tests leave out
// ---------------------------------------------------------------------------

// Odd dividers, long dead times, three and four pulses at every ratio and the
// deepest scan-enable pipeline, each checked against the model
task cov_configs();
  blh_top_run run;
  program_globals();

  // Divider 3 with 15 cycles of dead time on both sides
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 3;
  run.cfg.dead_pre = 15;
  run.cfg.dead_post = 15;
  program_and_run(run);

  // Divider 5 with three pulses in a 1:1 domain
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 5;
  run.cfg.pulses[0] = 3;
  program_and_run(run);

  // Divider 6 with three pulses in a 1:2 domain
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 6;
  run.cfg.ratio_code[0] = 1;
  run.cfg.pulses[0] = 3;
  program_and_run(run);

  // Divider 8 with three and four pulses in 1:4 domains at depth 3
  run = generic_run(GENERIC_PART, 1, 2, 2, 4, 0);
  run.cfg.divider = 8;
  run.cfg.se_depth = 3;
  for (int unsigned d = 0; d < DOMAINS; d++) begin
    run.cfg.ratio_code[d] = 2;
    run.cfg.pulses[d] = (d == 0) ? 3 : 4;
  end
  program_and_run(run);
endtask
