// TAP status and handshake across warm and power-on resets, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_tap_reset(output bit handled);
  handled = 1;
  case (name)
    "tap_refused_status": tap_refused_status();
    "tap_por_stopped": tap_por_stopped();
    default: handled = 0;
  endcase
endtask

localparam int unsigned TAP_RESET_LOW_CYCLES = 2000;
localparam int unsigned TAP_RESET_WATCH_CYCLES = 3000;
localparam bit [31:0] TAP_REFUSED_VALUE = 32'h0000_1234;

// Capture the REGACC status with op 0 and check every status field
task pin_status_expect(string what, bit done, bit error, bit [31:0] rdata);
  bit [63:0] status;
  pin_dr_scan(50, 0, status);
  blh_top_log::info(
      $sformatf("%s: status %h data %h in cycle %0d", what, status[3:0], status[49:18], env.cycle()
      ));
  blh_top_log::check({what, ": done"}, status[0], done);
  blh_top_log::check({what, ": error"}, status[1], error);
  blh_top_log::check({what, ": core in reset"}, status[2], 0);
  blh_top_log::check({what, ": busy"}, status[3], 0);
  blh_top_log::check({what, ": bits 17:4"}, status[17:4], 0);
  blh_top_log::check({what, ": read data"}, status[49:18], rdata);
endtask

// Hold rst_n low, optionally send a write update while the core is in reset,
// then scan the status from the thaw on
task refused_status_round(bit refused_update, bit [31:0] last_rdata);
  string what = refused_update ? "after a refused update" : "without an update";
  longint unsigned fall;
  longint unsigned thaw;

  // Shift the write up to its update before the reset
  if (refused_update) pin_regacc_request(2'd2, blh_top_regs::BUDGET, TAP_REFUSED_VALUE);

  // Assert rst_n at a falling clk edge, so the next edge is edge 1
  env.wait_cycles(1);
  fall = env.cycle();
  env.part_vif.rst_n = 1'b0;
  blh_top_log::info($sformatf("rst_n low for %0d cycles, %s", TAP_RESET_LOW_CYCLES, what));

  // Send the update inside the internal reset, where it must be refused at once
  if (refused_update) begin
    env.wait_cycles(WARM_RESET_EDGE + 3);
    pin_update();
    pin_status_in_reset();
  end

  // Release rst_n and wait past the thaw
  while (env.cycle() < fall + TAP_RESET_LOW_CYCLES) env.wait_cycles(1);
  env.part_vif.rst_n = 1'b1;
  thaw = fall + guard_thaw_edge(TAP_RESET_LOW_CYCLES + 1);
  while (env.cycle() < thaw + 3) env.wait_cycles(1);
  blh_top_log::info(
      $sformatf("rst_n released in cycle %0d, guard thawed after cycle %0d", env.cycle(), thaw));

  // Scan the status from the third tck edge after the thaw on
  while (env.cycle() < thaw + TAP_RESET_WATCH_CYCLES) begin
    pin_status_expect($sformatf("status %0d cycles after the thaw, %s", env.cycle() - thaw, what),
                      1, refused_update, last_rdata);
    repeat (2) pin_tms(0);
  end
endtask

// Status drops core in reset after the thaw, also when an update was refused in the reset
task tap_refused_status();
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;

  env.tap.reset();
  pins_take();

  // Select REGACC with a read of ID
  pin_regacc(2'd1, blh_top_regs::ID, 0, rdata, error, core_in_reset);
  blh_top_log::check("ID over TAP before the resets", rdata, 32'h424C_0100);
  blh_top_log::check("ID over TAP before the resets: error", error, 0);

  // Reset without an update, then with one
  refused_status_round(0, 32'h424C_0100);
  refused_status_round(1, 32'h424C_0100);

  // Check that the refused write had no effect and that the next access runs
  env.apb.read_check(blh_top_regs::BUDGET, 32'hFFFF, '1, "BUDGET after a refused TAP write");
  pin_regacc(2'd1, blh_top_regs::ID, 0, rdata, error, core_in_reset);
  blh_top_log::check("ID over TAP after the resets", rdata, 32'h424C_0100);
  blh_top_log::check("ID over TAP after the resets: error", error, 0);
  blh_top_log::check("ID over TAP after the resets: core in reset", core_in_reset, 0);
  pins_release();
endtask

// A write update, one idle tck edge with the request up, tck stopped, then
// por_n of 1 to 10 cycles and tck restarted in Test-Logic-Reset
task tap_por_stopped();
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;

  env.tap.reset();
  pins_take();
  for (int unsigned width = 1; width <= 10; width++) begin
    int unsigned stop_cycles = (width % 2 == 1) ? 40 : 1 + width / 2;
    int unsigned restart_cycles = 1 + width % 3;
    bit [31:0] value = 32'h0000_0200 | (width << 4);
    string what = $sformatf(
        "por_n of %0d cycles, tck stopped %0d cycles before it", width, stop_cycles
    );

    // Update a write and take one more edge in Run-Test/Idle
    pin_regacc_request(2'd2, REG_LOG_STALL_LIMIT, value);
    pin_update();
    pin_tms(0);

    // Stop tck and pulse por_n with rst_n high
    pin_stop(stop_cycles);
    env.check_counters();
    env.wait_cycles(1);
    env.part_vif.por_n = 1'b0;
    env.wait_cycles(width);
    env.part_vif.por_n = 1'b1;
    pin_state = TAP_TLR;
    pin_ir = blh_tap_agent::IR_IDCODE;
    blh_top_log::info({what, ": por_n released"});

    // Restart tck with five edges of tms high
    pin_stop(restart_cycles);
    repeat (5) pin_tms(1);

    // Read ID, then check that the write before the reset is gone and a new one lands
    pin_regacc(2'd1, blh_top_regs::ID, 0, rdata, error, core_in_reset);
    blh_top_log::check({what, ": ID over TAP"}, rdata, 32'h424C_0100);
    blh_top_log::check({what, ": ID over TAP error"}, error, 0);
    blh_top_log::check({what, ": ID over TAP core in reset"}, core_in_reset, 0);
    env.apb.read_check(REG_LOG_STALL_LIMIT, 32'h0100, '1, {what, ": LOG_STALL_LIMIT reset value"});
    pin_regacc(2'd2, REG_LOG_STALL_LIMIT, value + 1, rdata, error, core_in_reset);
    blh_top_log::check({what, ": TAP write after the reset error"}, error, 0);
    env.apb.read_check(REG_LOG_STALL_LIMIT, value + 1, '1, {what, ": TAP write after the reset"});
  end
  pins_release();
  env.apb.write(REG_LOG_STALL_LIMIT, 32'h0100);
endtask
