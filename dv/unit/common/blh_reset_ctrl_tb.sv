// Warm reset sequencer unit testbench

module blh_reset_ctrl_tb;

  import blh_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned PERIOD = 2 * HALF_PERIOD;
  localparam int unsigned PULSES = 3000;
  // Reach stage counts tried besides the build's own
  localparam int unsigned MAX_STAGES = 6;
  localparam int unsigned LANES = MAX_STAGES + 1;

  logic clk;
  logic por_n;
  logic rst_n;
  logic finish;

  int errors[LANES];
  int warm_resets[LANES];
  int reassert_in_trail[LANES];
  int pulses_in_lead[LANES];
  int por_releases[LANES];
  int slice_resets[LANES];
  int slice_releases[LANES];
  int slice_lead_min[LANES];
  int slice_trail_min[LANES];
  int total_errors;
  int por_pulses;

  // Controller counts for a reach stage count. The freeze reaches the slice
  // flops through the reach stages and one boundary flop, and the release
  // through the slice's synchronizer, and the trail is at least one cycle.
  function automatic int unsigned lead_for(input int unsigned stages);
    return SLICE_FREEZE_LEAD + stages;
  endfunction

  function automatic int unsigned trail_for(input int unsigned stages);
    int trail;
    trail = int'(SLICE_FREEZE_TRAIL + RESET_SYNC_STAGES) - 1 - int'(stages);
    return (trail < 1) ? 1 : unsigned'(trail);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // One lane for each stage count from 1 to MAX_STAGES
  for (genvar stages = 1; stages <= MAX_STAGES; stages++) begin : g_lane
    blh_reset_ctrl_lane #(
        .STAGES      (stages),
        .FREEZE_LEAD (lead_for(stages)),
        .FREEZE_TRAIL(trail_for(stages))
    ) lane (
        .clk              (clk),
        .por_n            (por_n),
        .rst_n            (rst_n),
        .finish           (finish),
        .errors           (errors[stages-1]),
        .warm_resets      (warm_resets[stages-1]),
        .reassert_in_trail(reassert_in_trail[stages-1]),
        .pulses_in_lead   (pulses_in_lead[stages-1]),
        .por_releases     (por_releases[stages-1]),
        .slice_resets     (slice_resets[stages-1]),
        .slice_releases   (slice_releases[stages-1]),
        .slice_lead_min   (slice_lead_min[stages-1]),
        .slice_trail_min  (slice_trail_min[stages-1])
    );
  end

  // One lane with the build's own counts from the package
  blh_reset_ctrl_lane #(
      .STAGES      (FABRIC_STAGES),
      .FREEZE_LEAD (RESET_FREEZE_LEAD),
      .FREEZE_TRAIL(RESET_FREEZE_TRAIL)
  ) lane_build (
      .clk              (clk),
      .por_n            (por_n),
      .rst_n            (rst_n),
      .finish           (finish),
      .errors           (errors[MAX_STAGES]),
      .warm_resets      (warm_resets[MAX_STAGES]),
      .reassert_in_trail(reassert_in_trail[MAX_STAGES]),
      .pulses_in_lead   (pulses_in_lead[MAX_STAGES]),
      .por_releases     (por_releases[MAX_STAGES]),
      .slice_resets     (slice_resets[MAX_STAGES]),
      .slice_releases   (slice_releases[MAX_STAGES]),
      .slice_lead_min   (slice_lead_min[MAX_STAGES]),
      .slice_trail_min  (slice_trail_min[MAX_STAGES])
  );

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
    finish = 1'b0;
    por_pulses = 0;
    por_n = 1'b1;
    rst_n = 1'b1;
    #1;
    por_n = 1'b0;
    rst_n = 1'b0;
    #(3 * PERIOD + 2);
    por_n = 1'b1;
    wait_off_edge(4);
    rst_n = 1'b1;
    $display("build lane: %0d reach stages, lead %0d, trail %0d", FABRIC_STAGES, RESET_FREEZE_LEAD,
             RESET_FREEZE_TRAIL);

    // Toggle the warm reset at random phases and lengths
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      case ($urandom_range(
          3
      ))
        0: wait_off_edge(1);
        1: wait_off_edge(8);
        default: wait_off_edge(30);
      endcase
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
        $display("%0d pulses, %0d warm resets in the build lane", pulse + 1,
                 warm_resets[MAX_STAGES]);
      end
    end
    #(20 * PERIOD);

    // Judge every lane
    finish = 1'b1;
    #1;
    $display("%0d power-on resets", por_pulses);
    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
    end
    if (por_pulses == 0) begin
      $display("ERROR: no power-on reset pulse");
      total_errors++;
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: blh_reset_ctrl_tb with %0d errors", total_errors);
    end
    $display("PASS: blh_reset_ctrl_tb");
    $finish;
  end

endmodule
