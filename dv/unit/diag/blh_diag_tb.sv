// Diag unit testbench

module blh_diag_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_diag_tb_pkg::*;

  // Flops between Diag and the slice logic: the fabric's port flops, the reach
  // stages and the slice's boundary flops
  localparam int unsigned DOWN_STAGES = FABRIC_ONE_WAY - 1;
  localparam int unsigned UP_STAGES = FABRIC_ONE_WAY;

  logic clk;
  blh_diag_if vif (.clk(clk));
  blh_diag_if mon (.clk(clk));

  blh_slice_status_t slice_status[NUM_PARTITIONS];
  blh_slice_status_t [NUM_PARTITIONS-1:0] central_status;
  blh_slice_status_t [NUM_PARTITIONS-1:0] up_q[UP_STAGES];
  logic [NUM_PARTITIONS-1:0] grant_q[DOWN_STAGES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  blh_diag dut (
      .clk                      (clk),
      .por_n                    (vif.por_n),
      .rst_n                    (vif.rst_n),
      .fabric_diag_record       (vif.record),
      .diag_fabric_record_credit(vif.record_credit),
      .fabric_diag_status       (central_status),
      .diag_fabric_rerun_grant  (vif.rerun_grant),
      .sched_diag_end           (vif.sched_end),
      .diag_sched_report_pending(vif.report_pending),
      .sm_done                  (vif.sm_done),
      .sm_result                (vif.sm_result),
      .sm_fault_valid           (vif.fault_valid),
      .sm_fault_ready           (vif.fault_ready),
      .sm_fault_partition       (vif.fault_partition),
      .sm_fault_code            (vif.fault_code),
      .sm_fault_interval        (vif.fault_interval),
      .irq                      (vif.irq),
      .diag_access_log          (vif.log),
      .access_diag_log_pop      (vif.log_pop),
      .diag_access_irq          (vif.irq_status),
      .access_diag_irq_clear    (vif.irq_clear),
      .access_diag_irq_enable   (vif.irq_enable),
      .diag_access_result       (vif.result)
  );

  // Model the fabric's port flops, the reach stages and the slice's flops in both directions
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      up_q[0][p] <= vif.rst_n ? slice_status[p] : '0;
    end
    for (int unsigned stage = 1; stage < UP_STAGES; stage++) begin
      up_q[stage] <= up_q[stage-1];
    end
    grant_q[0] <= vif.rerun_grant;
    for (int unsigned stage = 1; stage < DOWN_STAGES; stage++) begin
      grant_q[stage] <= grant_q[stage-1];
    end
  end

  assign central_status = up_q[UP_STAGES-1];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      vif.status[p] = central_status[p];
    end
  end

  // Show the environment every input from another central unit as the
  // logic of Diag sees it, behind its port registers
  always_ff @(posedge clk) begin
    mon.record <= vif.record;
    mon.status <= vif.status;
    mon.sched_end <= vif.sched_end;
    mon.log_pop <= vif.log_pop;
    mon.irq_clear <= vif.irq_clear;
    mon.irq_enable <= vif.irq_enable;
  end

  assign mon.rst_n = vif.rst_n;
  assign mon.record_credit = vif.record_credit;
  assign mon.rerun_grant = vif.rerun_grant;
  assign mon.report_pending = vif.report_pending;
  assign mon.sm_done = vif.sm_done;
  assign mon.sm_result = vif.sm_result;
  assign mon.fault_valid = vif.fault_valid;
  assign mon.fault_ready = vif.fault_ready;
  assign mon.fault_partition = vif.fault_partition;
  assign mon.fault_code = vif.fault_code;
  assign mon.fault_interval = vif.fault_interval;
  assign mon.irq = vif.irq;
  assign mon.log = vif.log;
  assign mon.irq_status = vif.irq_status;
  assign mon.result = vif.result;

  diag_env env;
  bit running;
  int unsigned irq_errors;
  blh_irq_t enable_prev;

  // Step the environment once per cycle
  always @(posedge clk) begin
    if (running && vif.rst_n) begin
      blh_slice_status_t next_status[NUM_PARTITIONS];
      env.step();
      if (vif.irq != ((vif.irq_status & enable_prev) != '0)) begin
        irq_errors++;
      end
      enable_prev = mon.irq_enable;
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        next_status[p] = slice_status[p];
      end
      env.drive(next_status, grant_q[DOWN_STAGES-1]);
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        slice_status[p] <= next_status[p];
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        slice_status[p] <= '0;
      end
    end
  end

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset the core, and everything else as well for a power-on reset
  task automatic apply_reset(bit power_on);
    running = 0;
    if (power_on) vif.por_n <= 1'b0;
    vif.rst_n <= 1'b0;
    vif.record <= '0;
    vif.sched_end <= '0;
    vif.fault_ready <= 1'b0;
    vif.log_pop <= 1'b0;
    vif.irq_clear <= '0;
    cycles(4);
    if (power_on) env.clear();
    else env.clear_warm();
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      if (env.slices[p].rerun == diag_slice::RERUN_WANTED) begin
        env.slices[p].abandoned++;
      end
      env.slices[p].outbox.delete();
      env.slices[p].rerun  = diag_slice::RERUN_NONE;
      env.slices[p].status = '0;
    end
    if (power_on) vif.por_n <= 1'b1;
    vif.rst_n <= 1'b1;
    cycles(UP_STAGES + 1);
    running = 1;
  endtask

  task automatic drain(string name);
    int unsigned waited;
    int unsigned left;
    env.stop_traffic = 1;
    env.knobs.pop_percent = 100;
    env.knobs.fault_ready_percent = 100;
    env.knobs.rerun_percent = 0;
    env.knobs.drop_percent = 0;
    waited = 0;
    do begin
      cycles(20);
      waited += 20;
      left = env.log_expected.size() + (env.report_expected != '0);
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        left += env.slices[p].outbox.size();
        left += (env.slices[p].rerun != diag_slice::RERUN_NONE);
      end
    end while ((left != 0) && (waited < 50000));
    cycles(20);
    if (left != 0) begin
      env.fail($sformatf("%s: %0d items left after the drain", name, left));
    end
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      if (env.slices[p].grants + env.slices[p].abandoned != env.slices[p].requests) begin
        env.fail($sformatf(
                 "%s: partition %0d got %0d rerun grants and %0d abandoned for %0d requests",
                 name,
                 p,
                 env.slices[p].grants,
                 env.slices[p].abandoned,
                 env.slices[p].requests
                 ));
      end
    end
    $display("[%0d] %s: drained after %0d cycles", env.cycle, name, waited);
    env.summary();
    env.stop_traffic = 0;
    env.knobs.pop_percent = 40;
    env.knobs.fault_ready_percent = 50;
    env.knobs.rerun_percent = 1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned failures;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("diag unit test: %0d partitions, reach stages %0d, seed %0d", NUM_PARTITIONS,
             FABRIC_STAGES, seed);
    env = new(vif, mon);
    irq_errors = 0;
    vif.irq_enable = '1;
    apply_reset(1);

    $display("[%0d] random traffic", env.cycle);
    cycles(20000);
    drain("random traffic");

    $display("[%0d] records from every slice under backpressure", env.cycle);
    env.knobs.record_percent = 25;
    env.knobs.pop_percent = 4;
    cycles(20000);
    env.knobs.record_percent = 5;
    drain("backpressure");

    $display("[%0d] fault ready held low over repeated ends", env.cycle);
    env.knobs.fault_ready_percent = 0;
    env.knobs.end_percent = 3;
    env.knobs.sched_end_percent = 10;
    cycles(5000);
    env.knobs.fault_ready_percent = 2;
    cycles(5000);
    env.knobs.end_percent = 1;
    env.knobs.sched_end_percent = 2;
    drain("fault ready low");

    $display("[%0d] reruns that hit their time limit", env.cycle);
    env.knobs.rerun_percent = 5;
    env.knobs.overflow_percent = 50;
    env.knobs.clear_percent = 30;
    cycles(20000);
    env.knobs.overflow_percent = 10;
    env.knobs.clear_percent = 5;
    drain("rerun limit");

    $display("[%0d] reset in mid-traffic", env.cycle);
    env.knobs.record_percent = 25;
    env.knobs.pop_percent = 10;
    cycles(3000);
    apply_reset(1);
    env.knobs.record_percent = 5;
    env.knobs.pop_percent = 40;
    cycles(3000);
    drain("after reset");

    $display("[%0d] fault reports waiting across a warm reset", env.cycle);
    env.knobs.fault_ready_percent = 0;
    env.knobs.end_percent = 3;
    cycles(3000);
    $display("[%0d] %0d reports waiting at the reset", env.cycle, $countones(env.report_expected));
    if ($countones(env.report_expected) < 2) begin
      env.fail("fewer than two fault reports were waiting at the warm reset");
    end
    apply_reset(0);
    cycles(200);
    env.knobs.fault_ready_percent = 20;
    env.knobs.end_percent = 1;
    cycles(3000);
    drain("reports across a warm reset");

    $display("[%0d] dropped count saturates", env.cycle);
    env.knobs.drop_percent = 100;
    cycles(70000 / NUM_PARTITIONS);
    env.knobs.drop_percent = 0;
    cycles(10);
    if (vif.log.dropped != 16'hFFFF) begin
      env.fail($sformatf("dropped count %0d did not saturate", vif.log.dropped));
    end
    drain("dropped count");

    if (env.races == 0) begin
      env.fail("no set-clear race on IRQ_STATUS was exercised");
    end
    if (env.overflow_ends == 0) begin
      env.fail("no rerun reached its time limit");
    end
    if (irq_errors != 0) begin
      env.fail($sformatf("irq output wrong in %0d cycles", irq_errors));
    end
    failures = env.errors;
    if (failures == 0) begin
      $display("PASS: diag unit test");
    end else begin
      $display("FAIL: diag unit test, %0d errors", failures);
    end
    $finish;
  end

endmodule
