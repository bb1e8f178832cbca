// Requests that meet a cancel

class sched_rerequest_case;
  localparam int unsigned FIRST = 0;
  localparam int unsigned SECOND = 1;

  sched_test test;
  virtual blh_sched_if vif;

  function new(sched_test test);
    this.test = test;
    this.vif  = test.vif;
  endfunction

  // Drive the command and the safety-manager request port for one cycle
  task drive(blh_sw_cmd_t command, logic [P-1:0] sm_request);
    vif.cmd <= command;
    vif.sm_test_req <= sm_request;
    @(posedge vif.clk);
    vif.cmd <= '0;
    vif.sm_test_req <= '0;
  endtask

  // Abort FIRST twice so that its second cancel waits behind the end of the
  // first, then request it again from two classes, the second class gap
  // cycles after the first. Commands and safety-manager requests each pass one
  // input flop, so both are driven in the cycle they are meant to meet. FIRST
  // must come out of it with the better class.
  task cancel_and_request(bit sm_first, int unsigned gap);
    blh_sw_cmd_t command[8];
    logic [P-1:0] sm_request[8];
    int unsigned late;

    foreach (command[cycle]) begin
      command[cycle] = '0;
      sm_request[cycle] = '0;
    end
    command[0].abort_run[FIRST] = 1'b1;
    command[1].start[FIRST] = 1'b1;
    command[2].abort_run[FIRST] = 1'b1;
    late = 3 + gap;
    if (sm_first) begin
      sm_request[3][FIRST] = 1'b1;
      command[late].start[FIRST] = 1'b1;
    end else begin
      command[3].start[FIRST]   = 1'b1;
      sm_request[late][FIRST] = 1'b1;
    end

    test.sw_start(P'(1) << FIRST);
    test.cycles(4);
    foreach (command[cycle]) begin
      drive(command[cycle], sm_request[cycle]);
    end
  endtask

  // Release both partitions at once and check that FIRST is admitted first
  task check_order(string label);
    int unsigned admissions[2];
    int unsigned waited;
    admissions[0] = test.scoreboard.admissions[FIRST];
    admissions[1] = test.scoreboard.admissions[SECOND];
    test.expect_true(vif.status.pending[FIRST] && vif.status.pending[SECOND], {
                     label, ": both partitions pending while passed over"});
    vif.cfg.update_mask <= '0;
    waited = 0;
    while ((test.scoreboard.admissions[FIRST] == admissions[0]) &&
           (test.scoreboard.admissions[SECOND] == admissions[1]) && (waited < 200)) begin
      test.cycles(1);
      waited++;
    end
    test.expect_true(test.scoreboard.admissions[FIRST] == admissions[0] + 1, {
                     label, ": safety-manager request admitted first"});
    test.expect_true(test.scoreboard.admissions[SECOND] == admissions[1], {
                     label, ": software request of higher priority waits"});
  endtask

  // Run every order of the two classes at several gaps
  task run();
    $display("[%0d] requests of two classes around a cancel", test.scoreboard.cycle);
    test.knobs.fail_percent = 0;
    for (int unsigned order = 0; order < 2; order++) begin
      for (int unsigned gap = 1; gap <= 3; gap++) begin
        string label;
        label = $sformatf("rerequest %s first, gap %0d", (order == 0) ? "sm" : "software", gap);

        // Keep both pending, SECOND from software at the higher priority
        vif.cfg.budget <= '1;
        vif.cfg.cost[FIRST] <= 8'd5;
        vif.cfg.cost[SECOND] <= 8'd5;
        vif.cfg.prio[FIRST] <= 2'd0;
        vif.cfg.prio[SECOND] <= 2'd3;
        vif.cfg.update_mask <= P'(3);
        test.cycles(4);
        test.sw_start(P'(1) << SECOND);

        cancel_and_request(order == 0, gap);
        test.cycles(40);
        check_order(label);
        test.drain(label);
      end
    end
  endtask

endclass
