// Scheduler unit testbench

module blh_sched_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_sched_tb_pkg::*;

  localparam int unsigned DOWN_STAGES = FABRIC_PORT_STAGES + FABRIC_STAGES;
  localparam int unsigned UP_STAGES = DOWN_STAGES + 1;
  localparam int unsigned P = NUM_PARTITIONS;
  // A full run takes about 75,000 cycles in both builds, so a run four times
  // as long has hung
  localparam longint unsigned CYCLE_LIMIT = 64'd300_000;

  logic clk;
  blh_sched_if vif (.clk(clk));
  blh_sched_if mon (.clk(clk));

  blh_slice_ctrl_t [NUM_PARTITIONS-1:0] sched_ctrl;
  blh_slice_status_t [NUM_PARTITIONS-1:0] central_status;
  blh_slice_ctrl_t [NUM_PARTITIONS-1:0] down_q[DOWN_STAGES];
  blh_slice_status_t [NUM_PARTITIONS-1:0] up_q[UP_STAGES];
  blh_sched_status_t sched_status;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  blh_scheduler dut (
      .clk                      (clk),
      .rst_n                    (vif.rst_n),
      .sm_test_req              (vif.sm_test_req),
      .sm_abort                 (vif.sm_abort),
      .access_sched_cfg         (vif.cfg),
      .access_sched_cmd         (vif.cmd),
      .sched_access_snap_req    (vif.snap_req),
      .access_sched_snap_taken  (vif.snap_taken),
      .access_sched_snap_rsp    (vif.snap_rsp),
      .sched_fabric_ctrl        (sched_ctrl),
      .fabric_sched_status      (central_status),
      .sched_diag_end           (vif.diag_end),
      .diag_sched_report_pending(vif.report_pending),
      .sched_access_status      (sched_status)
  );

  // Model the status input register of Access
  always_ff @(posedge clk) begin
    vif.status <= sched_status;
  end

  // Model the fabric's port flops and the reach stages in both directions
  always_ff @(posedge clk) begin
    down_q[0] <= vif.rst_n ? sched_ctrl : '0;
    for (int unsigned stage = 1; stage < DOWN_STAGES; stage++) begin
      down_q[stage] <= down_q[stage-1];
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      up_q[0][p] <= vif.slice_status[p];
    end
    for (int unsigned stage = 1; stage < UP_STAGES; stage++) begin
      up_q[stage] <= up_q[stage-1];
    end
  end

  assign central_status   = up_q[UP_STAGES-1];
  assign vif.sched_ctrl   = sched_ctrl;
  assign vif.sched_status = central_status;
  assign vif.slice_ctrl   = down_q[DOWN_STAGES-1];

  // Show the scoreboard every input from another central unit as the
  // scheduler's logic sees it, behind the scheduler's port registers
  always_ff @(posedge clk) begin
    mon.cfg <= vif.cfg;
    mon.cmd <= vif.cmd;
    mon.snap_taken <= vif.snap_taken;
    mon.snap_rsp <= vif.snap_rsp;
    mon.report_pending <= vif.report_pending;
    mon.sched_status <= vif.sched_status;
  end

  assign mon.rst_n = vif.rst_n;
  assign mon.sm_test_req = vif.sm_test_req;
  assign mon.sm_abort = vif.sm_abort;
  assign mon.snap_req = vif.snap_req;
  assign mon.diag_end = vif.diag_end;
  assign mon.status = vif.status;
  assign mon.slice_ctrl = vif.slice_ctrl;
  assign mon.slice_status = vif.slice_status;
  assign mon.sched_ctrl = vif.sched_ctrl;

  sched_test test;
  sched_rerequest_case rerequest;
  sched_cancel_request_case cancel_request;
  sched_prio_write_case prio_write;
  longint unsigned cycle_limit;
  longint unsigned cycles;

  function automatic int unsigned error_count();
    int unsigned count;
    count = test.errors + test.scoreboard.errors + test.access.errors + test.diag.errors;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      count += test.slices[p].errors;
    end
    return count;
  endfunction

  // Stop at the first error or past the cycle limit
  always @(posedge clk) begin
    if (test != null) begin
      cycles++;
      if (error_count() != 0) begin
        $fatal(1, "FAIL: scheduler unit test, stopped at its first error");
      end
      if (cycles > cycle_limit) begin
        $fatal(1, "FAIL: scheduler unit test, still running after %0d cycles", cycle_limit);
      end
    end
  end

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) begin
      cycle_limit = CYCLE_LIMIT;
    end
    void'($urandom(seed));
    $display("scheduler unit test: %0d partitions, reach stages %0d, seed %0d", NUM_PARTITIONS,
             FABRIC_STAGES, seed);
    test = new(vif, mon);
    rerequest = new(test);
    cancel_request = new(test);
    prio_write = new(test);
    vif.rst_n = 1'b0;
    vif.cfg = '0;
    test.run_agents();
    test.reset(1'b1);
    test.default_config();

    // Random traffic goes to every partition in every phase
    // Long runs in the first phase, so that every partition is busy at once
    test.use_partitions(0, P);
    test.knobs.run_min = 200;
    test.knobs.run_max = 800;
    test.random_traffic("random requests", 8000, 0, 0);
    test.drain("random requests");
    test.knobs.run_min = 30;
    test.knobs.run_max = 200;
    test.expect_true(test.peak_busy == P, $sformatf(
                     "random requests: at most %0d partitions busy at once, expected all %0d",
                     test.peak_busy, P));

    test.random_traffic("random with budget writes", 10000, 1, 2);
    test.drain("random with budget writes");

    test.knobs.crc_percent = 15;
    test.knobs.config_percent = 15;
    test.knobs.ready_percent = 20;
    test.knobs.snap_delay_min = 20;
    test.knobs.snap_delay_max = 90;
    test.random_traffic("slow and failing snapshots", 8000, 1, 2);
    test.drain("slow and failing snapshots");
    test.knobs.crc_percent = 0;
    test.knobs.config_percent = 0;
    test.knobs.ready_percent = 60;
    test.knobs.snap_delay_min = 2;
    test.knobs.snap_delay_max = 20;

    test.knobs.stop_delay_max = 30;
    test.knobs.reset_timeout_percent = 5;
    test.random_traffic("holds, resumes and faults", 10000, 5, 1);
    test.drain("holds, resumes and faults");
    test.knobs.stop_delay_max = 8;

    test.random_traffic("reset in mid-traffic", 3000, 2, 2);
    test.reset(1'b1);
    test.default_config();
    test.random_traffic("after reset", 5000, 2, 2);
    test.drain("after reset");
    test.use_partitions(0, P);

    test.default_config();
    test.dr03();
    test.default_config();
    test.dr02();
    test.default_config();
    test.dr08();
    test.default_config();
    test.aborts();
    test.abort_with_request();
    test.dr16_reset();
    test.default_config();
    test.dr16_budget();
    test.default_config();
    test.repriced_end();
    test.default_config();
    test.abort_behind_busy_end();
    test.default_config();
    test.recover_meets_end();
    test.default_config();
    cancel_request.run();
    test.default_config();
    rerequest.run();
    test.default_config();
    prio_write.run();

    failures = error_count();
    $display("directed checks: %0d, cycles: %0d", test.checks, cycles);
    if (failures == 0) begin
      $display("PASS: scheduler unit test");
    end else begin
      $fatal(1, "FAIL: scheduler unit test, %0d errors", failures);
    end
    $finish;
  end

endmodule
