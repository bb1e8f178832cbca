// Warm reset sequencer unit testbench

module blh_reset_ctrl_tb;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned PERIOD = 2 * HALF_PERIOD;
  localparam int unsigned PULSES = 3000;
  localparam int unsigned FREEZE_LEAD = blh_pkg::RESET_FREEZE_LEAD;
  localparam int unsigned FREEZE_TRAIL = blh_pkg::RESET_FREEZE_TRAIL;

  logic clk;
  logic por_n;
  logic rst_n;
  logic guard_freeze;
  logic core_rst_n;
  logic core_por_n;

  // Reference state
  logic model_sync_first;
  logic model_sync_last;
  logic model_core_rst_n;
  logic model_freeze;
  logic model_leading;
  logic model_thawing;
  logic model_valid = 1'b0;
  int unsigned model_por_edges;
  int unsigned model_lead;
  int unsigned model_trail;

  // Outcome counters
  int errors;
  int warm_resets;
  int reassert_in_trail;
  int pulses_in_lead;
  int por_pulses;
  int por_releases;

  blh_reset_ctrl #(
      .FREEZE_LEAD (FREEZE_LEAD),
      .FREEZE_TRAIL(FREEZE_TRAIL)
  ) dut (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  (core_por_n)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Step the reference at every edge. The freeze follows the first
  // synchronizer stage and is held for the whole sequence, and the lead
  // counts from the cycle after the freeze.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      model_sync_first = 1'b0;
      model_sync_last = 1'b0;
      model_core_rst_n = 1'b0;
      model_freeze = 1'b1;
      model_leading = 1'b0;
      model_thawing = 1'b0;
      model_lead = 0;
      model_trail = 0;
      model_valid = 1'b1;
    end else begin
      if (!model_core_rst_n) begin
        if (model_sync_last) begin
          model_core_rst_n = 1'b1;
          model_thawing = 1'b1;
          model_trail = 0;
        end
      end else if (model_leading) begin
        model_lead++;
        if (model_lead == FREEZE_LEAD) begin
          model_core_rst_n = 1'b0;
          model_leading = 1'b0;
          warm_resets++;
        end
      end else if (model_thawing) begin
        if (!model_sync_last) begin
          model_thawing = 1'b0;
          model_leading = 1'b1;
          model_lead = 0;
          reassert_in_trail++;
        end else begin
          model_trail++;
          if (model_trail == FREEZE_TRAIL) model_thawing = 1'b0;
        end
      end else if (model_freeze) begin
        model_leading = 1'b1;
        model_lead = 0;
      end
      model_freeze = model_leading || model_thawing || !model_core_rst_n || !model_sync_first;
      model_sync_last = model_sync_first;
      model_sync_first = rst_n;
    end
  end

  // Count the edges since por_n rose. The central power-on reset releases
  // after the second.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      model_por_edges = 0;
    end else if (model_por_edges < 2) begin
      model_por_edges++;
      if (model_por_edges == 2) por_releases++;
    end
  end

  // Compare outputs halfway through each cycle
  always @(negedge clk) begin
    if (model_valid && (guard_freeze !== model_freeze || core_rst_n !== model_core_rst_n)) begin
      $display("ERROR at %0t: guard_freeze %b core_rst_n %b, expected %b %b", $time, guard_freeze,
               core_rst_n, model_freeze, model_core_rst_n);
      errors++;
    end
    if (model_valid && core_por_n !== (por_n && model_por_edges == 2)) begin
      $display("ERROR at %0t: core_por_n %b after %0d edges with por_n %b", $time, core_por_n,
               model_por_edges, por_n);
      errors++;
    end
  end

  // Check the core reset and the freeze one step after power-on reset asserts
  always @(negedge por_n) begin
    #1;
    if (guard_freeze !== 1'b1 || core_rst_n !== 1'b0 || core_por_n !== 1'b0) begin
      $display("ERROR at %0t: por_n did not reset the core behind a freeze at once", $time);
      errors++;
    end
  end

  // Wait a random time that never lands on a clock edge
  task automatic wait_off_edge(input int unsigned max_cycles);
    int unsigned delay;
    delay = $urandom_range(max_cycles * PERIOD);
    #(delay);
    if ($time % HALF_PERIOD == 0) begin
      #1;
    end
  endtask

  initial begin
    errors = 0;
    warm_resets = 0;
    reassert_in_trail = 0;
    pulses_in_lead = 0;
    por_pulses = 0;
    por_releases = 0;
    por_n = 1'b1;
    rst_n = 1'b1;
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
    #(3 * PERIOD + 2);
    por_n = 1'b1;
    wait_off_edge(4);
    rst_n = 1'b1;

    // Toggle the warm reset at random phases and lengths
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      case ($urandom_range(
          3
      ))
        0: wait_off_edge(1);
        1: wait_off_edge(8);
        default: wait_off_edge(30);
      endcase
      if (model_leading) begin
        pulses_in_lead++;
      end
      rst_n = 1'b0;
      case ($urandom_range(
          3
      ))
        0: wait_off_edge(1);
        1: wait_off_edge(4);
        default: wait_off_edge(20);
      endcase
      rst_n = 1'b1;

      // Pulse power-on reset now and then, at any phase. Each pulse spans an
      // edge, because the checker sees resets only at clock edges.
      if ($urandom_range(49) == 0) begin
        wait_off_edge(6);
        por_n = 1'b0;
        por_pulses++;
        #(PERIOD);
        wait_off_edge(3);
        por_n = 1'b1;
      end
      if (pulse % 1000 == 999) begin
        $display("%0d pulses, %0d warm resets", pulse + 1, warm_resets);
      end
    end
    #(20 * PERIOD);

    // Judge the run
    $display("freeze lead %0d, trail %0d", FREEZE_LEAD, FREEZE_TRAIL);
    $display(
        "%0d warm resets, %0d re-asserted in the trailing freeze, %0d pulses in the lead, %0d power-on resets",
        warm_resets, reassert_in_trail, pulses_in_lead, por_pulses);
    $display("%0d releases of the central power-on reset", por_releases);
    if (warm_resets < 1000 || reassert_in_trail == 0 || pulses_in_lead == 0 || por_pulses == 0 ||
        por_releases <= 1) begin
      $display("ERROR: stimulus missed a sequence corner");
      errors++;
    end
    if (!core_rst_n || guard_freeze || !core_por_n) begin
      $display("ERROR: sequencer did not return to run");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: blh_reset_ctrl_tb with %0d errors", errors);
    end
    $display("PASS: blh_reset_ctrl_tb");
    $finish;
  end

endmodule
