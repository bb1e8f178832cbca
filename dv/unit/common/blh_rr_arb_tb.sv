// Round-robin arbiter unit testbench

module blh_rr_arb_tb;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_PERIOD = 10000;
  localparam int unsigned LANES = 3;
  localparam int unsigned LANE_N[LANES] = '{16, 5, 1};

  int errors[LANES];
  int grants[LANES];
  int worst_wait[LANES];
  int total_errors;

  `include "blh_unit_traffic.svh"

  // Full-size, odd-size and single requester lanes
  blh_rr_arb_lane #(
      .N(LANE_N[0])
  ) lane_16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (errors[0]),
      .grants    (grants[0]),
      .worst_wait(worst_wait[0])
  );

  blh_rr_arb_lane #(
      .N(LANE_N[1])
  ) lane_5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (errors[1]),
      .grants    (grants[1]),
      .worst_wait(worst_wait[1])
  );

  blh_rr_arb_lane #(
      .N(LANE_N[2])
  ) lane_1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .errors    (errors[2]),
      .grants    (grants[2]),
      .worst_wait(worst_wait[2])
  );

  // Judge the run once the traffic has stopped
  initial begin
    @(traffic_done);
    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("N=%0d: %0d grants, longest wait %0d grants, %0d errors", LANE_N[lane],
               grants[lane], worst_wait[lane], errors[lane]);
      total_errors += errors[lane];
      if (grants[lane] < 5000) begin
        $display("ERROR N=%0d: only %0d grants", LANE_N[lane], grants[lane]);
        total_errors++;
      end
      if (LANE_N[lane] > 1 && worst_wait[lane] != int'(LANE_N[lane]) - 1) begin
        $display("ERROR N=%0d: traffic never made a requester wait the full round", LANE_N[lane]);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: blh_rr_arb_tb with %0d errors", total_errors);
    end
    $display("PASS: blh_rr_arb_tb");
    $finish;
  end

endmodule
