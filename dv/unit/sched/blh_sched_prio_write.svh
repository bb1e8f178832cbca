// Priority writes around a request

class sched_prio_write_case;
  localparam int unsigned LOW = 0;
  localparam int unsigned RAISED = 1;
  localparam int unsigned BLOCKER = 2;
  localparam int unsigned SNAP_DELAY = 30;

  sched_test test;
  virtual blh_sched_if vif;

  function new(sched_test test);
    this.test = test;
    this.vif  = test.vif;
  endfunction

  // Request both partitions in one cycle and raise the priority of RAISED
  // above that of LOW offset cycles later (earlier when negative). The
  // register port shows a write from the cycle in which the write completes.
  task request_and_write(int offset);
    int first;
    int last;
    first = (offset < 0) ? offset : 0;
    last  = (offset > 0) ? offset : 0;
    for (int cycle = first; cycle <= last; cycle++) begin
      vif.sm_test_req <= (cycle == 0) ? ((P'(1) << LOW) | (P'(1) << RAISED)) : '0;
      if (cycle == offset) begin
        vif.cfg.prio[RAISED] <= 2'd3;
      end
      @(posedge vif.clk);
    end
    vif.sm_test_req <= '0;
  endtask

  // LOW above RAISED, both cheap enough to run side by side
  task setup();
    vif.cfg.budget <= '1;
    vif.cfg.update_mask <= '0;
    vif.cfg.cost[LOW] <= 8'd5;
    vif.cfg.cost[RAISED] <= 8'd5;
    vif.cfg.cost[BLOCKER] <= 8'd5;
    vif.cfg.prio[LOW] <= 2'd2;
    vif.cfg.prio[RAISED] <= 2'd1;
    test.cycles(8);
  endtask

  // Return the partition admitted first, or -1 if none was
  task first_admitted(int unsigned low_before, int unsigned raised_before, output int partition);
    int unsigned waited;
    waited = 0;
    partition = -1;
    while ((partition < 0) && (waited < 200)) begin
      test.cycles(1);
      waited++;
      if (test.scoreboard.admissions[RAISED] != raised_before) begin
        partition = RAISED;
      end else if (test.scoreboard.admissions[LOW] != low_before) begin
        partition = LOW;
      end
    end
  endtask

  // Sweep the write from three cycles before the request to three after.
  // The new priority ranks the request exactly when the write completes no
  // later than PRIO_LEAD cycles after it.
  task around_request();
    for (int offset = -3; offset <= 3; offset++) begin
      int unsigned low_before;
      int unsigned raised_before;
      int partition;
      int expected;
      setup();
      low_before = test.scoreboard.admissions[LOW];
      raised_before = test.scoreboard.admissions[RAISED];
      request_and_write(offset);
      first_admitted(low_before, raised_before, partition);
      expected = (offset <= int'(PRIO_LEAD)) ? RAISED : LOW;
      $display("  write %0d cycles after the request: partition %0d admitted first", offset,
               partition);
      test.expect_true(partition == expected, $sformatf(
                       "priority write %0d cycles after the request: partition %0d first, expected %0d",
                       offset, partition, expected));
      test.drain($sformatf("priority write at offset %0d from the request", offset));
    end
  endtask

  // Keep both partitions pending behind the snapshot of BLOCKER, and raise
  // the priority of RAISED around the snapshot response. Both requests are
  // old by then, so the model and the scoreboard rank the first admission by
  // the priority that the decision used, which the sweep moves across.
  task around_snapshot();
    bit seen[2];
    seen = '{0, 0};
    test.knobs.ready_percent = 100;
    test.knobs.snap_delay_min = SNAP_DELAY;
    test.knobs.snap_delay_max = SNAP_DELAY;
    for (int offset = -3; offset <= 3; offset++) begin
      int unsigned low_before;
      int unsigned raised_before;
      int unsigned waited;
      int partition;
      setup();
      low_before = test.scoreboard.admissions[LOW];
      raised_before = test.scoreboard.admissions[RAISED];

      // Admit BLOCKER and request both others while its snapshot runs
      test.sw_start(P'(1) << BLOCKER);
      waited = 0;
      while (!(vif.snap_taken && (vif.snap_req.partition == PART_W'(BLOCKER))) && (waited < 100))
      begin
        test.cycles(1);
        waited++;
      end
      test.expect_true(waited < 100, "priority write around a snapshot: snapshot taken");
      test.sm_pulse((P'(1) << LOW) | (P'(1) << RAISED), '0);

      // The response shows SNAP_DELAY + 1 cycles after the cycle in which
      // the request was taken
      test.cycles(SNAP_DELAY - 1 + offset);
      vif.cfg.prio[RAISED] <= 2'd3;
      first_admitted(low_before, raised_before, partition);
      $display("  write %0d cycles after the snapshot response: partition %0d admitted first",
               offset, partition);
      test.expect_true(partition >= 0, "priority write around a snapshot: an admission");
      if (partition >= 0) seen[partition] = 1;
      test.drain($sformatf("priority write at offset %0d from a snapshot response", offset));
    end
    test.expect_true(seen[LOW] && seen[RAISED],
                     "priority write around a snapshot: both orders met in the sweep");
    test.knobs.ready_percent = 60;
    test.knobs.snap_delay_min = 2;
    test.knobs.snap_delay_max = 20;
  endtask

  task run();
    $display("[%0d] priority write around a request", test.scoreboard.cycle);
    test.knobs.fail_percent = 0;
    around_request();
    $display("[%0d] priority write around a snapshot response", test.scoreboard.cycle);
    around_snapshot();
  endtask

endclass
