// Requests behind a waiting cancel

class sched_cancel_request_case;
  sched_test test;
  virtual blh_sched_if vif;

  function new(sched_test test);
    this.test = test;
    this.vif  = test.vif;
  endfunction

  // Cancel four pending requests twice, so that the second cancels wait for
  // their end slots, and request the partitions again gap cycles after the
  // second abort, while those cancels still wait. Each partition ends
  // cancelled twice and keeps one merged request.
  task request_behind_cancel(int unsigned gap);
    int unsigned cancels[P];
    int unsigned admissions[P];
    int unsigned count;
    logic [P-1:0] group;
    string label;

    count = (P < 4) ? P : 4;
    group = P'((1 << count) - 1);
    label = $sformatf("request behind a waiting cancel, gap %0d", gap);
    $display("[%0d] %s", test.scoreboard.cycle, label);
    vif.cfg.budget <= '1;
    vif.cfg.update_mask <= group;
    test.cycles(2);
    for (int unsigned p = 0; p < count; p++) begin
      cancels[p] = test.scoreboard.cancels[p];
      admissions[p] = test.scoreboard.admissions[p];
    end

    // Fill the end slots, cancel again behind them and request once more
    test.sw_start(group);
    test.cycles(4);
    test.sw_abort(group);
    test.sw_start(group);
    test.sw_abort(group);
    test.cycles(gap);
    test.sw_start(group);

    // Merge a better and a worse class into the kept request
    test.sm_pulse(group, '0);
    test.sw_start(group);
    test.cycles(40);
    test.expect_true((vif.status.pending & group) == group, {
                     label, ": the new requests stay pending"});
    for (int unsigned p = 0; p < count; p++) begin
      test.expect_true(test.scoreboard.cancels[p] == cancels[p] + 2, $sformatf(
                       "%s: partition %0d cancelled %0d times, expected 2",
                       label, p, test.scoreboard.cancels[p] - cancels[p]));
    end

    // Admit each kept request exactly once
    vif.cfg.update_mask <= '0;
    test.drain(label);
    for (int unsigned p = 0; p < count; p++) begin
      test.expect_true(test.scoreboard.admissions[p] == admissions[p] + 1, $sformatf(
                       "%s: partition %0d admitted %0d times, expected once",
                       label, p, test.scoreboard.admissions[p] - admissions[p]));
    end
  endtask

  task run();
    for (int unsigned gap = 0; gap <= 2; gap++) begin
      request_behind_cancel(gap);
    end
  endtask

endclass
