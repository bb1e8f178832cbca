// Safety-manager inputs at a warm reset release, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_reset_inputs(output bit handled);
  handled = 1;
  case (name)
    "reset_warm_sm_inputs": reset_warm_sm_inputs();
    default: handled = 0;
  endcase
endtask

// Rising clk edges, from the first that samples rst_n high, that fall in the
// internal warm reset, and the first edge after it
localparam int unsigned SM_EDGES_IN_RESET = 3;
localparam int unsigned SM_FIRST_LIVE_EDGE = 4;

bit sm_quiesce_watch_on;
bit sm_quiesce_rose;

// Note any quiesce_req rise of p
task sm_watch_quiesce(int unsigned p);
  sm_quiesce_rose = 0;
  while (sm_quiesce_watch_on) begin
    env.wait_cycles(1);
    if (env.part_vif.quiesce_req[p]) sm_quiesce_rose = 1;
  end
endtask

// Warm reset with every partition in service, then sm_test_req[p] high from
// the given edge after rst_n rises for length edges
task sm_request_at_release(int unsigned p, int unsigned first_edge, int unsigned length);
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;
  warm_assert();
  env.wait_cycles(8);

  // Release at a falling edge, so the next rising edge is the first
  warm_release();
  env.wait_cycles(first_edge - 1);
  env.sm.vif.test_req[p] = 1'b1;
  env.wait_cycles(length);
  env.sm.vif.test_req[p] = 1'b0;
  wait (freeze_watch_done);
  env.wait_cycles(4);
endtask

// Requests that only the internal warm reset sees are lost, and one from
// the first edge after it lifts is taken
task reset_warm_sm_inputs();
  int unsigned p = GENERIC_PART;
  bit [7:0] zero_entry[$];
  blh_top_done_t done;
  blh_top_report_t report;
  bit seen;
  bit [31:0] pending;
  bit [31:0] running;

  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  sm_quiesce_watch_on  = 1;
  fork
    sm_watch_quiesce(p);
  join_none

  // Request only at the edges inside the internal reset
  for (int unsigned length = 1; length <= SM_EDGES_IN_RESET; length++) begin
    blh_top_log::info($sformatf("sm_test_req high at the first %0d edges after rst_n rises", length
                      ));
    sm_request_at_release(p, 1, length);
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, $sformatf(
                       "PENDING after a request at the first %0d edges", length));
    env.apb.read_check(blh_top_regs::RUNNING, 0, '1, $sformatf(
                       "RUNNING after a request at the first %0d edges", length));
    env.wait_cycles(1500);
    check_no_done(p, "for a request seen only inside the internal warm reset");
    if (sm_quiesce_rose) begin
      blh_top_log::error(
          $sformatf(
          "partition %0d quiesced for a request seen only inside the internal warm reset", p));
    end
  end

  // Request at the first edge past the internal reset
  blh_top_log::info($sformatf("sm_test_req high at edge %0d after rst_n rises", SM_FIRST_LIVE_EDGE
                    ));
  sm_request_at_release(p, SM_FIRST_LIVE_EDGE, 1);
  env.apb.read(blh_top_regs::PENDING, pending);
  env.apb.read(blh_top_regs::RUNNING, running);
  if (!pending[p] && !running[p]) begin
    blh_top_log::error($sformatf(
                       "partition %0d: request at edge %0d after rst_n rose neither pending nor running",
                       p,
                       SM_FIRST_LIVE_EDGE
                       ));
  end

  // The window and table hold their reset values, a zero table whose CRC is
  // not the zero EXPECTED_CRC
  for (int unsigned index = 0; index < 20; index++) zero_entry.push_back(8'h00);
  if (blh_crc32c_model::of_bytes(zero_entry) == 32'h0) begin
    blh_top_log::error("model CRC of a zero table entry is zero, so the run end is not known");
  end
  env.wait_done(p, 4000, done, seen);
  if (seen) blh_top_log::check("result of the request after the reset", done.result, MODEL_CRC);
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error($sformatf("partition %0d: no fault report for the CRC error", p));
  else blh_top_log::check("fault code of the CRC error", report.code, MODEL_CRC);
  if (sm_quiesce_rose) begin
    blh_top_log::error($sformatf("partition %0d quiesced for a run with a CRC error", p));
  end
  sm_quiesce_watch_on = 0;
  env.wait_cycles(2);
  env.apb.strict_waits = 1;
endtask
