// FIFO unit testbench

module blh_fifo_tb;

  import blh_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MIN_POPS = 2000;
  localparam int unsigned RESET_PERIOD = 5000;
  localparam int unsigned LANES = 3;

  int errors[LANES];
  int pops[LANES];
  int full_cycles[LANES];
  int empty_cycles[LANES];
  int total_errors;

  `include "blh_unit_traffic.svh"

  // Shallow, medium and wide record lanes
  blh_fifo_lane #(
      .DEPTH (2),
      .data_t(logic [11:0])
  ) lane_depth2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .errors      (errors[0]),
      .pops        (pops[0]),
      .full_cycles (full_cycles[0]),
      .empty_cycles(empty_cycles[0])
  );

  blh_fifo_lane #(
      .DEPTH (8),
      .data_t(logic [31:0])
  ) lane_depth8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .errors      (errors[1]),
      .pops        (pops[1]),
      .full_cycles (full_cycles[1]),
      .empty_cycles(empty_cycles[1])
  );

  blh_fifo_lane #(
      .DEPTH (16),
      .data_t(blh_fail_record_t)
  ) lane_record (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .errors      (errors[2]),
      .pops        (pops[2]),
      .full_cycles (full_cycles[2]),
      .empty_cycles(empty_cycles[2])
  );

  // Judge the run once the traffic has stopped
  initial begin
    @(traffic_done);
    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d pops, %0d full cycles, %0d empty cycles, %0d errors", lane,
               pops[lane], full_cycles[lane], empty_cycles[lane], errors[lane]);
      total_errors += errors[lane];
      if (pops[lane] < MIN_POPS || full_cycles[lane] == 0 || empty_cycles[lane] == 0) begin
        $display("ERROR lane %0d: traffic did not reach full, empty and %0d pops", lane, MIN_POPS);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: blh_fifo_tb with %0d errors", total_errors);
    end
    $display("PASS: blh_fifo_tb");
    $finish;
  end

endmodule
