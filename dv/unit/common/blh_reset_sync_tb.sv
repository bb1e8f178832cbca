// Reset synchronizer unit testbench

module blh_reset_sync_tb;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned PERIOD = 2 * HALF_PERIOD;
  localparam int unsigned RELEASE_EDGES = 2;
  localparam int unsigned PULSES = 2000;
  // Time after a clock edge at which the reset input changes
  localparam int unsigned INPUT_PHASE = 2;

  logic clk;
  logic async_rst_n;
  logic sync_rst_n;

  // Reference state: rising clock edges seen since the reset input rose
  int unsigned edges_since_release;
  logic expected_rst_n;

  // Outcome counters
  int errors;
  int checks;
  int releases;
  int quick_pulses;
  int unsigned release_edges;

  blh_reset_sync dut (
      .clk        (clk),
      .async_rst_n(async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Count edges after the release, and clear the count on assertion
  always @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      edges_since_release <= 0;
    end else if (edges_since_release < RELEASE_EDGES) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  assign expected_rst_n = async_rst_n && (edges_since_release >= RELEASE_EDGES);

  // Sample the output in every time step that holds no clock edge and no
  // change of the reset input
  always begin
    #1;
    if ($time % HALF_PERIOD != 0 && $time % HALF_PERIOD != INPUT_PHASE) begin
      checks++;
      if (sync_rst_n !== expected_rst_n) begin
        errors++;
        if (errors <= 10) begin
          $display(
              "ERROR at %0t: sync_rst_n %b, expected %b (reset input %b, %0d edges since release)",
              $time, sync_rst_n, expected_rst_n, async_rst_n, edges_since_release);
        end
      end
    end
  end

  // Count the edges from each release to the output's rise
  always @(posedge async_rst_n) release_edges = 0;

  always @(posedge clk) begin
    if (async_rst_n) release_edges++;
  end

  always @(posedge sync_rst_n) begin
    releases++;
    if (release_edges != RELEASE_EDGES) begin
      errors++;
      $display("ERROR at %0t: released %0d clock edges after the reset input rose, expected %0d",
               $time, release_edges, RELEASE_EDGES);
    end
  end

  // Wait a random time that ends INPUT_PHASE after a clock edge
  task automatic wait_off_edge(input int unsigned max_cycles);
    int unsigned delay;
    delay = 1 + $urandom_range(max_cycles * PERIOD);
    #(delay);
    #((HALF_PERIOD + INPUT_PHASE - $time % HALF_PERIOD) % HALF_PERIOD);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    releases = 0;
    quick_pulses = 0;
    release_edges = 0;

    // Hold the reset from power-up, with no falling edge on the input
    $display("reset_sync: reset held from power-up");
    async_rst_n = 1'b0;
    #3;
    if (sync_rst_n !== 1'b0) begin
      errors++;
      $display("ERROR sync_rst_n %b under a reset held from power-up", sync_rst_n);
    end
    wait_off_edge(4);
    async_rst_n = 1'b1;

    // Assert and release at random phases, some again soon after a release
    $display("reset_sync: %0d reset pulses at random phases", PULSES);
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      wait_off_edge(($urandom_range(3) == 0) ? 1 : 6);
      async_rst_n = 1'b0;
      #1;
      if (sync_rst_n !== 1'b0) begin
        errors++;
        $display("ERROR at %0t: sync_rst_n %b one step after the reset input fell", $time,
                 sync_rst_n);
      end
      wait_off_edge(($urandom_range(1) == 0) ? 0 : 3);
      async_rst_n = 1'b1;
      if ($urandom_range(4) == 0) begin
        quick_pulses++;
        wait_off_edge(1);
        async_rst_n = 1'b0;
        wait_off_edge(1);
        async_rst_n = 1'b1;
      end
    end
    wait_off_edge(4);

    $display("reset_sync: %0d checks, %0d releases, %0d quick pulses, %0d errors", checks,
             releases, quick_pulses, errors);
    if (releases < int'(PULSES / 4)) begin
      errors++;
      $display("ERROR only %0d releases seen", releases);
    end
    if (errors == 0) begin
      $display("PASS blh_reset_sync_tb");
      $finish;
    end else begin
      $display("FAIL blh_reset_sync_tb");
      $fatal(1);
    end
  end

endmodule
