// One-port RAM unit testbench

module blh_ram_1p_tb;

  import blh_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LANES = 3;

  logic clk;
  logic run;
  int errors[LANES];
  int reads[LANES];
  int held_checks[LANES];
  int total_errors;

  // Table-sized, flop-sized and odd-depth lanes
  blh_ram_1p_lane #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_ENTRY_W)
  ) lane_table (
      .clk        (clk),
      .run        (run),
      .errors     (errors[0]),
      .reads      (reads[0]),
      .held_checks(held_checks[0])
  );

  blh_ram_1p_lane #(
      .DEPTH(16),
      .WIDTH(32)
  ) lane_small (
      .clk        (clk),
      .run        (run),
      .errors     (errors[1]),
      .reads      (reads[1]),
      .held_checks(held_checks[1])
  );

  blh_ram_1p_lane #(
      .DEPTH(6),
      .WIDTH(7)
  ) lane_odd (
      .clk        (clk),
      .run        (run),
      .errors     (errors[2]),
      .reads      (reads[2]),
      .held_checks(held_checks[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    run = 1'b0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (2) @(posedge clk);

    // Judge the run
    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d reads, %0d hold checks, %0d errors", lane, reads[lane],
               held_checks[lane], errors[lane]);
      total_errors += errors[lane];
      if (reads[lane] < 3000 || held_checks[lane] < 3000) begin
        $display("ERROR lane %0d: too few reads or hold checks", lane);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: blh_ram_1p_tb with %0d errors", total_errors);
    end
    $display("PASS: blh_ram_1p_tb");
    $finish;
  end

endmodule
