// Slice tests of ATE mask timing, included in blh_slice_tests

  // ---------------------------------------------------------------------------
  // ATE mask words that arrive before the previous mask is in use
  // ---------------------------------------------------------------------------

  // At divider 1 with loads of 4 to 6 shifts and a full input stream, the
  // next unload's mask words are waiting before the compactor has taken the
  // current mask, which must not be overwritten
  task ate_mask_ahead();
    for (int unsigned length = 4; length <= 6; length++) begin
      for (int unsigned init = 0; init <= 2; init++) begin
        blh_slice_run run;
        run = env.new_run($sformatf("ate_mask_ahead_%0d_init_%0d", length, init), 1, 4, length);
        run.cfg.ate_mode = 1;
        run.cfg.ate_count_code = 0;
        run.cfg.ate_base = 0;
        run.cfg.ate_init_cycles = init;
        run.cfg.divider = 1;
        random_timing(run.cfg);
        run.compute();
        env.fabric.ate_in_percent = 100;
        env.run_and_check(run, 0, 100000);
      end
    end
    env.fabric.ate_in_percent = 80;
  endtask
