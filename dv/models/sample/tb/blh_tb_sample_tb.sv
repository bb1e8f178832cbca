// Sample partition standalone test

module blh_tb_sample_tb
  import blh_tb_sample_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned CHAIN_LEN  = 8
);

  localparam int unsigned NUM_CELLS = NUM_CHAINS * CHAIN_LEN;
  localparam int unsigned MISSION_CYCLES = 4000;

  logic clk;
  logic scan_en;
  logic [NUM_TP-1:0] tp_en;
  logic [NUM_CHAINS-1:0] scan_in;
  logic [NUM_CHAINS-1:0] scan_out;
  // The checker resets asynchronously and the core clears synchronously,
  // because its scan cells have no reset
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic in_service;
  logic fence;
  logic mission_valid;
  sample_cmd_t mission_cmd;
  logic [DATA_W-1:0] mission_a;
  logic [DATA_W-1:0] mission_b;
  logic core_valid;
  sample_cmd_t core_cmd;
  logic [DATA_W-1:0] core_a;
  logic [DATA_W-1:0] core_b;
  logic out_valid;
  logic [PROD_W-1:0] out_result;
  sample_flags_t out_flags;
  logic [31:0] error_count;
  logic [31:0] op_count;
  int unsigned failures;

  // The fence holds the core inputs at 0 outside mission mode
  assign core_valid = fence ? 1'b0 : mission_valid;
  assign core_cmd = fence ? '0 : mission_cmd;
  assign core_a = fence ? '0 : mission_a;
  assign core_b = fence ? '0 : mission_b;

  blh_tb_sample_core #(
      .NUM_CHAINS(NUM_CHAINS),
      .CHAIN_LEN (CHAIN_LEN)
  ) u_core (
      .clk          (clk),
      .scan_en      (scan_en),
      .tp_en        (tp_en),
      .scan_in      (scan_in),
      .scan_out     (scan_out),
      .mission_clear(!rst_n),
      .in_valid     (core_valid),
      .in_cmd       (core_cmd),
      .in_a         (core_a),
      .in_b         (core_b),
      .out_valid    (out_valid),
      .out_result   (out_result),
      .out_flags    (out_flags)
  );

  blh_tb_sample_mission #(
      .SEED(7)
  ) u_mission (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_service (in_service),
      .in_valid   (mission_valid),
      .in_cmd     (mission_cmd),
      .in_a       (mission_a),
      .in_b       (mission_b),
      .out_valid  (out_valid),
      .out_result (out_result),
      .out_flags  (out_flags),
      .error_count(error_count),
      .op_count   (op_count)
  );

  // One edge of the partition clock
  task automatic pulse();
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  task automatic fail(input string message);
    failures++;
    $display("FAIL: %s", message);
  endtask

  // Reset, then run checked traffic
  task automatic run_mission(input string phase);
    rst_n = 1'b0;
    repeat (2) pulse();
    rst_n = 1'b1;
    fence = 1'b0;
    in_service = 1'b1;
    repeat (MISSION_CYCLES) pulse();
    in_service = 1'b0;
    repeat (8) pulse();
    $display("%s: %0d results checked (%0d saturated, %0d compares taken), %0d errors", phase,
             op_count, u_mission.saturated_count, u_mission.greater_count, error_count);
    if (error_count != 0) fail($sformatf("%s: %0d mission errors", phase, error_count));
    if (op_count < MISSION_CYCLES / 4) fail($sformatf("%s: only %0d results", phase, op_count));
    if (u_mission.saturated_count == 0) fail($sformatf("%s: no saturated result", phase));
    if (u_mission.greater_count == 0) fail($sformatf("%s: no compare taken", phase));
    fence = 1'b1;
  endtask

  // Shift a known pattern in and out of every chain
  task automatic check_chains();
    logic [NUM_CELLS-1:0] bits;
    int unsigned errors;
    errors = 0;
    for (int unsigned k = 0; k < NUM_CELLS; k++) bits[k] = 1'($urandom());
    scan_en = 1'b1;
    for (int unsigned shift = 0; shift < CHAIN_LEN; shift++) begin
      for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
        scan_in[chain] = bits[chain*CHAIN_LEN+shift];
      end
      pulse();
    end

    // Cell k sits in chain k mod C at position k div C
    for (int unsigned k = 0; k < NUM_CELLS; k++) begin
      if (u_core.cell_q[k] !== bits[(k%NUM_CHAINS)*CHAIN_LEN+k/NUM_CHAINS]) errors++;
    end
    if (errors != 0) fail($sformatf("%0d cells hold the wrong loaded bit", errors));

    // Unload shift p shows position p
    errors  = 0;
    scan_in = '0;
    for (int unsigned shift = 0; shift < CHAIN_LEN; shift++) begin
      for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
        if (scan_out[chain] !== bits[chain*CHAIN_LEN+shift]) errors++;
      end
      pulse();
    end
    scan_en = 1'b0;
    if (errors != 0) fail($sformatf("%0d unload bits differ", errors));
    $display("chain convention: %0d chains of %0d checked", NUM_CHAINS, CHAIN_LEN);
  endtask

  // Load, capture and unload random patterns, overlapping unload and load
  task automatic dump_captures(input string path, input int unsigned patterns,
                               input int unsigned pulses);
    int fd;
    logic [NUM_CELLS-1:0] load;
    logic [NUM_CELLS-1:0] next_load;
    logic [NUM_CELLS-1:0] captured;
    logic [NUM_TP-1:0] pattern_tp;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# sample partition captures from the standalone test");
    $fdisplay(fd, "chains %0d length %0d pulses %0d", NUM_CHAINS, CHAIN_LEN, pulses);

    for (int unsigned k = 0; k < NUM_CELLS; k++) next_load[k] = 1'($urandom());
    scan_en = 1'b1;
    for (int unsigned shift = 0; shift < CHAIN_LEN; shift++) begin
      for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
        scan_in[chain] = next_load[chain*CHAIN_LEN+shift];
      end
      pulse();
    end

    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      load = next_load;
      case (pattern % 4)
        0: pattern_tp = '1;
        1: pattern_tp = '0;
        default: pattern_tp = NUM_TP'($urandom());
      endcase

      // Capture window with a dead cycle each side
      scan_en = 1'b0;
      tp_en   = pattern_tp;
      #10;
      repeat (pulses) pulse();
      scan_en = 1'b1;
      #10;

      // Unload this response while loading the next pattern
      for (int unsigned k = 0; k < NUM_CELLS; k++) next_load[k] = 1'($urandom());
      for (int unsigned shift = 0; shift < CHAIN_LEN; shift++) begin
        for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
          captured[chain*CHAIN_LEN+shift] = scan_out[chain];
          scan_in[chain] = next_load[chain*CHAIN_LEN+shift];
        end
        pulse();
      end
      $fdisplay(fd, "P 0 %0d %02h %h %h", pattern, pattern_tp, load, captured);
    end
    scan_en = 1'b0;
    tp_en   = '0;
    scan_in = '0;
    $fclose(fd);
    $display("captures: %0d patterns with %0d pulses written to %s", patterns, pulses, path);
  endtask

  initial begin
    string dump_path;
    int unsigned patterns;
    int unsigned pulses;
    failures = 0;
    clk = 1'b0;
    scan_en = 1'b0;
    tp_en = '0;
    scan_in = '0;
    rst_n = 1'b0;
    in_service = 1'b0;
    fence = 1'b1;
    if (!$value$plusargs("patterns=%d", patterns)) patterns = 200;
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 2;
    $display("sample partition test: %0d chains of %0d", NUM_CHAINS, CHAIN_LEN);

    run_mission("mission before test");
    check_chains();
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_captures(dump_path, patterns, pulses);
    end
    run_mission("mission after test");

    if (failures == 0) $display("PASS: sample partition test");
    else $display("FAIL: sample partition test, %0d failures", failures);
    $finish;
  end

  final begin
    if (failures != 0) $fatal(1, "sample partition test failed");
  end

endmodule
