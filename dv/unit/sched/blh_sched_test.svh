// Scheduler tests

class sched_test;
  virtual blh_sched_if vif;
  sched_knobs knobs;
  sched_slice_stub slices[P];
  sched_access_stub access;
  sched_diag_stub diag;
  sched_scoreboard scoreboard;
  int unsigned errors;
  int unsigned checks;
  bit agents_on;
  int unsigned peak_busy;

  function new(virtual blh_sched_if vif, virtual blh_sched_if mon);
    this.vif = vif;
    knobs = new();
    for (int unsigned p = 0; p < P; p++) begin
      slices[p] = new(vif, knobs, p);
    end
    access = new(vif, knobs);
    diag = new(vif, knobs);
    scoreboard = new(mon, knobs);
    for (int unsigned p = 0; p < P; p++) begin
      scoreboard.slices[p] = slices[p];
    end
    scoreboard.access = access;
    errors = 0;
    checks = 0;
    agents_on = 0;
  endfunction

  function void fail(string text);
    $display("ERROR: [%0d] %s", scoreboard.cycle, text);
    errors++;
  endfunction

  function void expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      fail(text);
    end
  endfunction

  // Step every agent once per cycle
  task run_agents();
    fork
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && agents_on) begin
          scoreboard.step();
          for (int unsigned p = 0; p < P; p++) begin
            slices[p].step();
          end
          access.step();
          diag.step();
        end
      end
    join_none
  endtask

  task cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Reset the scheduler and every stub
  task reset(bit recover_some);
    logic [P-1:0] recover_mask;
    for (int unsigned p = 0; p < P; p++) begin
      recover_mask[p] = recover_some && chance(25);
    end
    reset_with(recover_mask, '0);
  endtask

  // Reset with the given slices in recovery, safety-manager requests raised
  // in the first cycle after release, and the given slices faulted with a
  // kept RESET_TIMEOUT end
  task reset_with(logic [P-1:0] recover_mask, logic [P-1:0] request_mask,
                  logic [P-1:0] kept_mask = '0);
    agents_on = 0;
    vif.rst_n <= 1'b0;
    vif.sm_test_req <= '0;
    vif.sm_abort <= '0;
    vif.cmd <= '0;
    vif.snap_taken <= 1'b0;
    vif.snap_rsp <= '0;
    vif.report_pending <= '0;
    for (int unsigned p = 0; p < P; p++) begin
      vif.slice_status[p] <= '0;
    end

    // Hold the reset until the free status has filled the testbench fabric, so
    // no status from before the reset is left in it
    cycles((STATUS_LAG > 4) ? STATUS_LAG : 4);
    for (int unsigned p = 0; p < P; p++) begin
      slices[p].clear();
      if (recover_mask[p]) begin
        slices[p].begin_recovery();
      end else if (kept_mask[p]) begin
        slices[p].keep_end(RESULT_RESET_TIMEOUT, STATUS_LAG + KEPT_END_LEAD);
      end
    end
    access.busy  = 0;
    diag.pending = '0;
    scoreboard.clear();
    scoreboard.new_model();
    vif.rst_n <= 1'b1;
    vif.sm_test_req <= request_mask;
    agents_on = 1;
    cycles(2);
  endtask

  // Drive the register-file side
  task default_config();
    blh_sched_cfg_t cfg;
    cfg = '0;
    cfg.budget = '1;
    cfg.hold_limit = '1;
    for (int unsigned p = 0; p < P; p++) begin
      cfg.cost[p] = COST_W'(draw(1, 40));
      cfg.prio[p] = PRIO_W'(draw(0, 3));
    end
    vif.cfg <= cfg;
    @(posedge vif.clk);
  endtask

  task pulse(blh_sw_cmd_t command);
    vif.cmd <= command;
    @(posedge vif.clk);
    vif.cmd <= '0;
  endtask

  task sw_start(logic [P-1:0] mask);
    blh_sw_cmd_t command;
    command = '0;
    command.start = mask;
    pulse(command);
  endtask

  task sw_abort(logic [P-1:0] mask);
    blh_sw_cmd_t command;
    command = '0;
    command.abort_run = mask;
    pulse(command);
  endtask

  task sw_recover(logic [P-1:0] mask);
    blh_sw_cmd_t command;
    command = '0;
    command.recover = mask;
    pulse(command);
  endtask

  task sm_pulse(logic [P-1:0] request_mask, logic [P-1:0] abort_mask);
    vif.sm_test_req <= request_mask;
    vif.sm_abort <= abort_mask;
    @(posedge vif.clk);
    vif.sm_test_req <= '0;
    vif.sm_abort <= '0;
  endtask

  task set_budget(int unsigned value);
    vif.cfg.budget <= BUDGET_W'(value);
    @(posedge vif.clk);
  endtask

  function logic [P-1:0] faulted_mask();
    logic [P-1:0] mask;
    for (int unsigned p = 0; p < P; p++) begin
      mask[p] = vif.sched_status[p].faulted;
    end
    return mask;
  endfunction

  function bit slices_idle();
    for (int unsigned p = 0; p < P; p++) begin
      if (slices[p].state != sched_slice_stub::SLICE_IDLE) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Stop every source and wait until nothing is left
  task drain(string name);
    int unsigned waited;
    vif.sm_test_req <= '0;
    vif.sm_abort <= '0;
    vif.cfg.timer_period <= '0;
    vif.cfg.update_mask <= '0;
    vif.cfg.budget <= '1;
    knobs.report_block = '0;
    knobs.reset_timeout_percent = 0;
    waited = 0;
    while (waited < 20000) begin
      cycles(50);
      waited += 50;
      if (faulted_mask() != '0) begin
        sw_recover(faulted_mask());
      end
      if (slices_idle() && (vif.status.running == '0) && (vif.status.pending == '0) &&
          (vif.report_pending == '0) && (vif.status.counted == '0)) begin
        break;
      end
    end
    cycles(20);
    scoreboard.check_idle();
    $display("[%0d] %s: drained after %0d cycles", scoreboard.cycle, name, waited);
    scoreboard.summary();
  endtask

  // Limit random requests to a window of partitions, wrapping around
  function void use_partitions(int unsigned first, int unsigned count);
    knobs.active = '0;
    for (int unsigned index = 0; index < count; index++) begin
      knobs.active[(first+index)%P] = 1'b1;
    end
  endfunction

  // Count the partitions with a run in progress
  function void note_busy();
    int unsigned busy = 0;
    for (int unsigned p = 0; p < P; p++) begin
      if (slices[p].state != sched_slice_stub::SLICE_IDLE) busy++;
    end
    if (busy > peak_busy) peak_busy = busy;
  endfunction

  // Random traffic from every active source
  task random_traffic(string name, int unsigned length, int unsigned budget_percent,
                      int unsigned abort_percent);
    $display("[%0d] %s: %0d cycles", scoreboard.cycle, name, length);
    for (int unsigned step = 0; step < length; step++) begin
      logic [P-1:0] sm_request;
      logic [P-1:0] sm_abort;
      blh_sw_cmd_t command;
      sm_request = '0;
      sm_abort = '0;
      command = '0;
      for (int unsigned p = 0; p < P; p++) begin
        sm_request[p] = chance(1);
        sm_abort[p] = (abort_percent != 0) && (($urandom % 1000) < abort_percent);
        command.start[p] = chance(1);
        command.abort_run[p] = (abort_percent != 0) && (($urandom % 1000) < abort_percent);
        command.recover[p] = vif.sched_status[p].faulted && chance(5);
      end
      sm_request &= knobs.active;
      sm_abort &= knobs.active;
      command.start &= knobs.active;
      command.abort_run &= knobs.active;
      command.keyon = ($urandom % 1000) < 3;
      vif.sm_test_req <= sm_request;
      vif.sm_abort <= sm_abort;
      vif.cmd <= command;
      if (chance(budget_percent)) begin
        vif.cfg.budget <= BUDGET_W'(draw(20, 160));
      end
      if (($urandom % 1000) < 5) begin
        vif.cfg.update_mask <= P'($urandom) & P'($urandom);
      end
      if (($urandom % 1000) < 5) begin
        int unsigned p;
        p = draw(0, P - 1);
        while (!knobs.active[p]) begin
          p = (p + 1) % P;
        end
        vif.cfg.cost[p] <= COST_W'(draw(1, 60));
        vif.cfg.prio[p] <= PRIO_W'(draw(0, 3));
      end
      if (($urandom % 2000) == 0) begin
        vif.cfg.timer_period <= draw(0, 1) ? 32'(draw(200, 2000)) : '0;
      end
      @(posedge vif.clk);
      note_busy();

      // Stop once the model has dropped states, since it checks no more
      if (scoreboard.model.overflows != 0) begin
        fail($sformatf(
             "%s: model state cap hit after %0d cycles, %0d states at most",
             name,
             step,
             scoreboard.model.peak_worlds
             ));
        break;
      end
    end
    vif.sm_test_req <= '0;
    vif.sm_abort <= '0;
    vif.cmd <= '0;
    $display("[%0d] %s: at most %0d partitions busy at once, at most %0d model states",
             scoreboard.cycle, name, peak_busy, scoreboard.model.peak_worlds);
  endtask

  // Budget 10, A and B of cost 5 running, C of cost 4 pending, budget to 6
  task dr03();
    longint unsigned stop_cycle;
    longint unsigned c_admit;
    $display("[%0d] DR-03: held run counts until its slice has stopped", scoreboard.cycle);
    knobs.run_min = 3000;
    knobs.run_max = 3000;
    knobs.stop_delay_max = 40;
    knobs.fail_percent = 0;
    vif.cfg.budget  <= 16'd10;
    vif.cfg.cost[0] <= 8'd5;
    vif.cfg.prio[0] <= 2'd3;
    vif.cfg.cost[1] <= 8'd5;
    vif.cfg.prio[1] <= 2'd0;
    vif.cfg.cost[2] <= 8'd4;
    vif.cfg.prio[2] <= 2'd2;
    cycles(4);
    sw_start(P'(3));
    cycles(60);
    expect_true(slices[0].shifting() && slices[1].shifting(), "DR-03: A and B run");
    sw_start(P'(4));
    cycles(20);
    expect_true(slices[2].state == sched_slice_stub::SLICE_IDLE, "DR-03: C waits for budget");
    c_admit = scoreboard.admissions[2];
    set_budget(6);
    while (!slices[1].stopped && (scoreboard.admissions[2] == c_admit)) begin
      cycles(1);
    end
    stop_cycle = slices[1].stop_cycle;
    expect_true(slices[1].stopped, "DR-03: B held and stopped");
    expect_true(scoreboard.admissions[2] == c_admit, "DR-03: C not admitted before B stopped");
    cycles(200);
    expect_true(slices[0].shifting(), "DR-03: A keeps running");
    expect_true(scoreboard.admissions[2] == c_admit, "DR-03: C does not fit beside A");
    expect_true(vif.status.enforced == 16'd6, "DR-03: enforced budget follows once B stopped");
    expect_true(vif.status.counted == 16'd5, "DR-03: only A counted");
    $display("  B stopped in slice cycle %0d", stop_cycle);
    knobs.run_min = 30;
    knobs.run_max = 200;
    knobs.stop_delay_max = 8;
    drain("DR-03");
    expect_true(scoreboard.admissions[2] == c_admit + 1, "DR-03: C admitted once A is done");
  endtask

  // Budget lowered below a running cost, then a hold past the hold limit
  task dr02();
    int unsigned budget_ends;
    $display("[%0d] DR-02: held run ends with a budget error", scoreboard.cycle);
    knobs.run_min = 4000;
    knobs.run_max = 4000;
    knobs.fail_percent = 0;
    vif.cfg.budget  <= 16'd8;
    vif.cfg.cost[0] <= 8'd6;
    vif.cfg.cost[1] <= 8'd3;
    cycles(4);
    sw_start(P'(1));
    cycles(60);
    budget_ends = slices[0].budget_aborts;
    set_budget(4);
    cycles(200);
    expect_true(slices[0].budget_aborts == budget_ends + 1,
                "DR-02: cost above budget ends the run");
    expect_true(slices[0].state == sched_slice_stub::SLICE_IDLE, "DR-02: run ended");
    sw_start(P'(2));
    cycles(80);
    expect_true(slices[1].state == sched_slice_stub::SLICE_RUN, "DR-02: later request admitted");
    sw_abort(P'(2));
    cycles(60);

    // Hold limit
    vif.cfg.budget <= 16'd10;
    vif.cfg.cost[0] <= 8'd5;
    vif.cfg.prio[0] <= 2'd0;
    vif.cfg.cost[1] <= 8'd5;
    vif.cfg.prio[1] <= 2'd3;
    vif.cfg.hold_limit <= 32'd300;
    cycles(4);
    sw_start(P'(3));
    cycles(60);
    budget_ends = slices[0].budget_aborts;
    set_budget(8);
    cycles(250);
    expect_true(slices[0].stopped, "DR-02: lower run held");
    expect_true(slices[0].budget_aborts == budget_ends, "DR-02: no end before the hold limit");
    cycles(150);
    expect_true(slices[0].budget_aborts == budget_ends + 1, "DR-02: hold limit ends the run");
    expect_true(slices[1].shifting(), "DR-02: higher run untouched");
    vif.cfg.hold_limit <= '1;
    knobs.run_min = 30;
    knobs.run_max = 200;
    drain("DR-02");
  endtask

  // Fault ready held low over repeated failing runs of one partition
  task dr08();
    int unsigned reports;
    int unsigned admissions;
    $display("[%0d] DR-08: one waiting report per partition", scoreboard.cycle);
    knobs.always_fail[0] = 1;
    knobs.report_block[0] = 1;
    knobs.crc_percent = 30;
    reports = diag.reports[0];
    admissions = scoreboard.admissions[0];
    vif.sm_test_req[0] <= 1'b1;
    cycles(2000);
    expect_true(diag.reports[0] == reports + 1, "DR-08: exactly one report while blocked");
    expect_true(scoreboard.admissions[0] == admissions + 1, "DR-08: no admission while blocked");
    for (int unsigned round = 0; round < 6; round++) begin
      knobs.report_block[0] = 0;
      while (diag.pending[0]) begin
        cycles(1);
      end
      knobs.report_block[0] = 1;
      cycles(1000);
    end
    expect_true(diag.reports[0] == reports + 7, "DR-08: one report per released slot");
    expect_true(scoreboard.admissions[0] == admissions + 7, "DR-08: one admission per report");
    vif.sm_test_req[0] <= 1'b0;
    knobs.always_fail[0] = 0;
    knobs.crc_percent = 0;
    drain("DR-08");
    expect_true(diag.errors == 0, "DR-08: no report overwritten");
  endtask

  // Aborts in every scheduler state
  task aborts();
    int unsigned cancels;
    int unsigned ends;
    int unsigned admissions;
    $display("[%0d] aborts in every scheduler state", scoreboard.cycle);
    knobs.fail_percent = 0;
    vif.cfg.budget <= '1;

    // Pending and passed over
    vif.cfg.update_mask[1] <= 1'b1;
    cycles(2);
    cancels = scoreboard.cancels[1];
    admissions = scoreboard.admissions[1];
    sw_start(P'(2));
    cycles(10);
    sw_abort(P'(2));
    cycles(40);
    expect_true(scoreboard.cancels[1] == cancels + 1, "abort: pending request cancelled");
    vif.cfg.update_mask[1] <= 1'b0;
    cycles(40);
    expect_true(scoreboard.admissions[1] == admissions, "abort: cancelled request never admitted");

    // Pending behind the budget, from the safety manager
    vif.cfg.budget  <= 16'd10;
    vif.cfg.cost[2] <= 8'd20;
    cycles(4);
    vif.cfg.budget <= 16'd30;
    cycles(4);
    knobs.run_min = 2000;
    knobs.run_max = 2000;
    vif.cfg.cost[3%P] <= 8'd20;
    cycles(4);
    sw_start(P'(1) << (3 % P));
    cycles(40);
    cancels = scoreboard.cancels[2];
    sm_pulse(P'(4), '0);
    cycles(20);
    sm_pulse('0, P'(4));
    cycles(40);
    expect_true(scoreboard.cancels[2] == cancels + 1, "abort: blocked request cancelled");
    sw_abort(P'(1) << (3 % P));
    knobs.run_min = 30;
    knobs.run_max = 200;
    vif.cfg.budget <= '1;
    cycles(60);

    // Snapshot request not yet accepted, and snapshot running
    for (int unsigned phase = 0; phase < 2; phase++) begin
      knobs.ready_percent = (phase == 0) ? 0 : 100;
      knobs.snap_delay_min = 60;
      knobs.snap_delay_max = 60;
      ends = scoreboard.snapshot_ends[0];
      admissions = scoreboard.admissions[0];
      sw_start(P'(1));
      cycles(20);
      expect_true(scoreboard.admissions[0] == admissions + 1, "abort: admitted");
      sw_abort(P'(1));
      cycles(10);
      knobs.ready_percent = 60;
      cycles(100);
      expect_true(scoreboard.snapshot_ends[0] == ends + 1, "abort: snapshot ends ABORTED");
      expect_true(slices[0].state == sched_slice_stub::SLICE_IDLE, "abort: slice never started");
    end
    knobs.snap_delay_min = 2;
    knobs.snap_delay_max = 20;

    // Running, and running while held
    knobs.run_min = 2000;
    knobs.run_max = 2000;
    ends = slices[0].user_aborts;
    sw_start(P'(1));
    cycles(100);
    sw_abort(P'(1));
    cycles(60);
    expect_true(slices[0].user_aborts == ends + 1, "abort: running slice aborted");
    vif.cfg.cost[0] <= 8'd10;
    vif.cfg.cost[1] <= 8'd10;
    vif.cfg.prio[0] <= 2'd0;
    vif.cfg.prio[1] <= 2'd3;
    vif.cfg.budget  <= 16'd20;
    cycles(4);
    sw_start(P'(3));
    cycles(100);
    set_budget(15);
    cycles(80);
    expect_true(vif.status.held[0], "abort: lower run held");
    sw_abort(P'(1));
    cycles(60);
    expect_true(slices[0].user_aborts == ends + 2, "abort: held slice aborted");
    expect_true(!vif.status.held[0] && !vif.status.running[0], "abort: held run gone");

    // Nothing pending or running: no effect
    ends = scoreboard.cancels[0];
    sw_abort(P'(1));
    cycles(40);
    expect_true(scoreboard.cancels[0] == ends, "abort: idle abort has no effect");
    knobs.run_min = 30;
    knobs.run_max = 200;
    drain("aborts");
  endtask

  // Abort and request of one partition in the same cycle
  task abort_with_request();
    blh_sw_cmd_t command;
    int unsigned admissions;
    int unsigned cancels;
    $display("[%0d] abort and request in one cycle", scoreboard.cycle);
    for (int unsigned p = 0; p < P; p++) begin
      admissions = scoreboard.admissions[p];
      cancels = scoreboard.cancels[p];
      command = '0;
      command.start[p] = 1'b1;
      command.abort_run[p] = 1'b1;
      pulse(command);
      cycles(30);
      expect_true(scoreboard.admissions[p] == admissions, "abort wins: no admission");
      expect_true(scoreboard.cancels[p] == cancels, "abort wins: nothing to cancel");
      expect_true(!vif.status.pending[p], "abort wins: nothing pending");
      admissions = scoreboard.admissions[p];
      vif.sm_test_req[p] <= 1'b1;
      vif.sm_abort[p] <= 1'b1;
      cycles(1);
      vif.sm_test_req[p] <= 1'b0;
      vif.sm_abort[p] <= 1'b0;
      cycles(30);
      expect_true(scoreboard.admissions[p] == admissions, "abort wins over sm request");
    end
    drain("abort with request");
  endtask

  // Requests to recovering slices from the first cycle after a warm reset.
  // Four partitions request, so that the model's states stay few.
  task dr16_reset();
    logic [P-1:0] requesting;
    logic [P-1:0] recovering;
    int unsigned admissions[P];
    $display("[%0d] DR-16: requests from the first cycle after reset", scoreboard.cycle);
    knobs.fail_percent = 0;
    requesting = P'(4'hF);

    // Fix the configuration across the resets, with distinct priorities
    vif.cfg <= '0;
    vif.cfg.budget <= '1;
    vif.cfg.hold_limit <= '1;
    for (int unsigned p = 0; p < P; p++) begin
      vif.cfg.cost[p] <= 8'd10;
      vif.cfg.prio[p] <= PRIO_W'(p);
    end
    cycles(2);

    for (int unsigned round = 0; round < 4; round++) begin
      recovering = '0;
      for (int unsigned p = 0; p < 4; p++) begin
        recovering[p] = ((p + round) % 2) == 0;
      end
      reset_with(recovering, requesting);
      for (int unsigned p = 0; p < P; p++) begin
        admissions[p] = scoreboard.admissions[p];
      end
      cycles(FABRIC_ROUND_TRIP);
      for (int unsigned p = 0; p < 4; p++) begin
        expect_true(scoreboard.admissions[p] == admissions[p],
                    $sformatf("DR-16: partition %0d not admitted within a round trip of reset", p));
      end
      cycles(600);
      for (int unsigned p = 0; p < 4; p++) begin
        expect_true(scoreboard.admissions[p] > admissions[p],
                    $sformatf("DR-16: partition %0d admitted once its status is fresh", p));
      end
      vif.sm_test_req <= '0;
      drain("DR-16 reset");
    end
  endtask

  // Budget raised, lowered, raised and lowered again with writes about one
  // or two round trips apart, starting from a held and stopped run. A resume
  // in that time makes the stopped status in flight stale, and it must not
  // release the cost of a run that shifts again.
  task dr16_budget();
    int unsigned gap;
    int unsigned admissions;
    $display("[%0d] DR-16: budget writes one and two round trips apart", scoreboard.cycle);
    knobs.run_min = 60000;
    knobs.run_max = 60000;
    knobs.stop_delay_max = 40;
    knobs.fail_percent = 0;
    vif.cfg.budget  <= 16'd20;
    vif.cfg.cost[0] <= 8'd10;
    vif.cfg.prio[0] <= 2'd3;
    vif.cfg.cost[1] <= 8'd10;
    vif.cfg.prio[1] <= 2'd0;
    vif.cfg.cost[2] <= 8'd5;
    vif.cfg.prio[2] <= 2'd1;
    cycles(4);
    sw_start(P'(3));
    cycles(80);
    expect_true(slices[0].shifting() && slices[1].shifting(), "DR-16: A and B run");

    // Hold B with C waiting, so C fits only once B has stopped
    admissions = scoreboard.admissions[2];
    sw_start(P'(4));
    cycles(40);
    expect_true(scoreboard.admissions[2] == admissions, "DR-16: C waits for budget");
    set_budget(15);
    cycles(300);
    expect_true(scoreboard.admissions[2] == admissions + 1, "DR-16: C admitted once B stopped");

    for (int unsigned round = 0; round < 2; round++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        gap = (round + 1) * FABRIC_ROUND_TRIP + offset;
        expect_true(slices[1].stopped && (vif.status.counted == 16'd15),
                    $sformatf("DR-16: B held and stopped before gap %0d", gap));
        set_budget(25);
        cycles(gap - 1);
        set_budget(15);
        cycles(gap - 1);
        set_budget(25);
        cycles(gap - 1);
        set_budget(15);
        cycles(300);
        expect_true(slices[1].state == sched_slice_stub::SLICE_RUN && slices[1].stopped,
                    $sformatf("DR-16: B held and stopped after gap %0d", gap));
        expect_true(slices[0].shifting() && slices[2].shifting(),
                    $sformatf("DR-16: A and C run after gap %0d", gap));
        expect_true((vif.status.counted == 16'd15) && (vif.status.enforced == 16'd15),
                    $sformatf("DR-16: A and C counted against 15 after gap %0d", gap));
      end
    end
    expect_true(scoreboard.admissions[2] == admissions + 1, "DR-16: C admitted once");
    sw_abort(P'(7));
    knobs.run_min = 30;
    knobs.run_max = 200;
    knobs.stop_delay_max = 8;
    drain("DR-16 budget");
  endtask

  // A held run whose cost was already released ends while a new request of
  // its partition waits behind it and its cost has just been rewritten. The
  // new run must be judged on the new cost. The end is placed at several
  // offsets from the write, so that one of them lands in the cycles in which
  // the fit flags still hold the old cost.
  task repriced_end();
    int unsigned admissions;
    int unsigned waited;
    $display("[%0d] repriced end: new run judged on the rewritten cost", scoreboard.cycle);
    knobs.fail_percent = 0;
    knobs.stop_delay_max = 4;
    for (int unsigned offset = 0; offset < 5; offset++) begin
      vif.cfg.budget  <= 16'd19;
      vif.cfg.cost[0] <= 8'd8;
      vif.cfg.prio[0] <= 2'd0;
      vif.cfg.cost[1] <= 8'd11;
      vif.cfg.prio[1] <= 2'd3;
      knobs.run_min = 100000;
      knobs.run_max = 100000;
      cycles(4);

      // Start partition 1, then admit partition 0 with a long snapshot
      sm_pulse(P'(2), '0);
      waited = 0;
      while ((slices[1].state != sched_slice_stub::SLICE_RUN) && (waited < 200)) begin
        cycles(1);
        waited++;
      end
      expect_true(slices[1].shifting(), "repriced end: 1 running");
      knobs.snap_delay_min = 60;
      knobs.snap_delay_max = 60;
      admissions = scoreboard.admissions[0];
      vif.sm_test_req[0] <= 1'b1;
      cycles(20);
      expect_true(scoreboard.admissions[0] == admissions + 1, "repriced end: 0 admitted");
      expect_true(slices[0].state == sched_slice_stub::SLICE_IDLE,
                  "repriced end: 0 still in its snapshot");

      // Lower the budget during the snapshot, so that 0 is held before it starts
      set_budget(11);
      cycles(12);
      expect_true(vif.status.held[0] && !vif.status.held[1], "repriced end: only 0 held");
      knobs.snap_delay_min = 2;
      knobs.snap_delay_max = 20;

      // 0 starts with its hold, stops, and its cost is released
      waited = 0;
      while (!((slices[0].state == sched_slice_stub::SLICE_RUN) && slices[0].stopped &&
               (vif.status.counted == 16'd11)) && (waited < 400)) begin
        cycles(1);
        waited++;
      end
      cycles(20);
      expect_true(slices[0].state == sched_slice_stub::SLICE_RUN && slices[0].stopped,
                  "repriced end: 0 started with its hold and stopped");
      expect_true((vif.status.counted == 16'd11) && (vif.status.enforced == 16'd11) &&
                  vif.status.held[0], "repriced end: only 1 counted, 0 held");

      // Raise the budget, rewrite the cost of 0 and end its run
      admissions = scoreboard.admissions[0];
      $display("  end of partition 0 placed %0d cycles after the writes", offset);
      vif.cfg.budget  <= 16'd27;
      vif.cfg.cost[0] <= 8'd20;
      slices[0].end_run(offset);
      cycles(60);
      expect_true(scoreboard.admissions[0] == admissions,
                  $sformatf("repriced end: 0 at cost 20 not admitted beside 1 (offset %0d)",
                            offset));
      expect_true((vif.status.counted == 16'd11) && (vif.status.enforced == 16'd27),
                  $sformatf("repriced end: 11 counted against 27 (offset %0d)", offset));

      // Once 1 ends, 0 fits at its new cost
      slices[1].end_run(0);
      cycles(60);
      expect_true(scoreboard.admissions[0] == admissions + 1,
                  $sformatf("repriced end: 0 admitted once 1 is done (offset %0d)", offset));
      expect_true(vif.status.counted == 16'd20,
                  $sformatf("repriced end: 20 counted (offset %0d)", offset));

      // Clear partition 0 for the next offset
      vif.sm_test_req[0] <= 1'b0;
      cycles(2);
      sw_abort(P'(1));
      knobs.run_min = 30;
      knobs.run_max = 200;
      drain($sformatf("repriced end, offset %0d", offset));
    end
    knobs.stop_delay_max = 8;
  endtask

  // After a warm reset a faulted slice sends the RESET_TIMEOUT end it kept
  // while its faulted status already shows. A recover command is placed at
  // every cycle around the arrival of that end, so that in one round the
  // scheduler takes the command in the cycle before the end arrives. The
  // recover must then wait until the end's fault report has been taken.
  task recover_meets_end();
    int unsigned p;
    int unsigned met;
    int unsigned recovers;
    int unsigned waited;
    p = P - 1;
    $display("[%0d] recover command meeting a kept faulted end", scoreboard.cycle);
    knobs.fail_percent = 0;
    knobs.reset_timeout_percent = 0;
    met = 0;
    for (int unsigned offset = 0; offset < KEPT_END_LEAD + 6; offset++) begin
      reset_with('0, '0, P'(1) << p);
      waited = 0;
      while (!vif.sched_status[p].faulted && (waited < 50)) begin
        cycles(1);
        waited++;
      end
      expect_true(vif.sched_status[p].faulted, "recover meets end: slice faulted after reset");
      cycles(offset);
      recovers = scoreboard.recovers[p];
      sw_recover(P'(1) << p);
      waited = 0;
      while ((scoreboard.recovers[p] == recovers) && (waited < 200)) begin
        cycles(1);
        waited++;
      end
      expect_true(scoreboard.recovers[p] == recovers + 1,
                  $sformatf("recover meets end: one recover sent (offset %0d)", offset));
      met += scoreboard.recovers_at_end[p];
      drain($sformatf("recover meets end, offset %0d", offset));
      expect_true(slices[p].state == sched_slice_stub::SLICE_IDLE,
                  $sformatf("recover meets end: slice recovered (offset %0d)", offset));
    end
    $display("  recover taken in the cycle before the kept end in %0d rounds", met);
    expect_true(met != 0, "recover meets end: a recover taken in the cycle before the end");
  endtask

  // Aborts that wait behind a busy end slot keep no request that never came
  task abort_behind_busy_end();
    int unsigned cancels[P];
    int unsigned admissions[P];
    int unsigned count;
    logic [P-1:0] group;

    // Four partitions fill the end slots for long enough, and the model
    // follows every order of their ends
    count = (P < 4) ? P : 4;
    group = P'((1 << count) - 1);
    $display("[%0d] aborts of pending requests while the end slots are busy", scoreboard.cycle);
    vif.cfg.budget <= '1;
    vif.cfg.update_mask <= group;
    cycles(2);
    for (int unsigned p = 0; p < count; p++) begin
      cancels[p] = scoreboard.cancels[p];
      admissions[p] = scoreboard.admissions[p];
    end

    // Fill the end slots with cancels, then cancel new requests behind them
    sw_start(group);
    cycles(4);
    sw_abort(group);
    sw_start(group);
    sw_abort(group);
    cycles(40);
    expect_true((vif.status.pending & group) == '0,
                "abort behind a busy end slot: nothing left pending");
    for (int unsigned p = 0; p < count; p++) begin
      expect_true(scoreboard.cancels[p] == cancels[p] + 2, $sformatf(
                  "abort behind a busy end slot: partition %0d cancelled %0d times, expected 2",
                  p, scoreboard.cancels[p] - cancels[p]));
    end

    // Nothing is admitted once the partitions are no longer passed over
    vif.cfg.update_mask <= '0;
    cycles(60);
    for (int unsigned p = 0; p < count; p++) begin
      expect_true(scoreboard.admissions[p] == admissions[p], $sformatf(
                  "abort behind a busy end slot: partition %0d admitted without a request", p));
    end
    drain("abort behind a busy end slot");
  endtask

endclass
