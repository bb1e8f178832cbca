// Register access from APB and TAP together, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_access(output bit handled);
  handled = 1;
  case (name)
    "apb_tap_same_cycle": apb_tap_same_cycle();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// APB and TAP writing in one clk cycle
// ---------------------------------------------------------------------------

localparam int unsigned SAME_CYCLE_LIMIT = 400;
localparam int unsigned APB_WRITE_CYCLES = 2;

// Cycle in which the next APB write completes, sampled at the falling edge
task port_apb_write_cycle(output longint unsigned at);
  int unsigned cycles = 0;
  do begin
    @(negedge env.part_vif.clk);
    #1ps;
    cycles++;
  end while (!(env.apb.vif.PSEL && env.apb.vif.PENABLE && env.apb.vif.PWRITE &&
               env.apb.vif.PREADY) && cycles < SAME_CYCLE_LIMIT);
  at = env.cycle();
  if (cycles >= SAME_CYCLE_LIMIT) blh_top_log::error("no APB write completed");
endtask

// Cycle in which irq is first seen high, sampled at the falling edge
task port_irq_cycle(output longint unsigned at);
  int unsigned cycles = 0;
  do begin
    @(negedge env.part_vif.clk);
    #1ps;
    cycles++;
  end while (!env.sm.vif.irq && cycles < SAME_CYCLE_LIMIT);
  at = env.cycle();
  if (cycles >= SAME_CYCLE_LIMIT) blh_top_log::error("irq did not rise");
endtask

// Finish a TAP access started over the pins and return its error flag
task pin_finish(output bit error);
  bit [31:0] rdata;
  bit core_in_reset;
  pin_regacc_status(rdata, error, core_in_reset);
  if (core_in_reset) blh_top_log::error("TAP status reports core in reset");
endtask

// End a run at once with BUDGET, which sets IRQ_STATUS.done
task set_irq_done();
  env.apb.write(blh_top_regs::BUDGET, 32'h1);
  env.scoreboard.budget_write(1);
  env.apb.write(blh_top_regs::part_cost(GENERIC_PART), 32'h5);
  env.scoreboard.cost[GENERIC_PART] = 5;
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << GENERIC_PART);
  env.wait_cycles(60);
  env.apb.read_check(blh_top_regs::IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.done after a refused run");
  env.sm.dones.delete();
endtask

// Measure, from the ports only, the cycle offset from an anchor falling edge
// to the cycle in which a TAP write lands, expressed as the completion cycle
// of an APB write that lands with it. Both masters reach irq through the one
// register-file port, so the APB write to IRQ_ENABLE gives the irq latency
// and the TAP write to IRQ_ENABLE is then placed against it.
task calibrate_tap_write(output int tap_offset);
  longint unsigned apb_done;
  longint unsigned irq_rise;
  longint unsigned anchor;
  int irq_latency;
  bit error;

  // Latency from an APB write to IRQ_ENABLE to irq
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);
  if (env.sm.vif.irq) blh_top_log::error("irq high with IRQ_ENABLE clear");
  fork
    env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h1);
    port_apb_write_cycle(apb_done);
    port_irq_cycle(irq_rise);
  join
  irq_latency = int'(irq_rise - apb_done);
  blh_top_log::info($sformatf("APB write to irq: %0d cycles", irq_latency));
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);

  // The same write from the TAP, updated at an anchor edge
  pin_regacc_request(2'd2, blh_top_regs::IRQ_ENABLE, 32'h1);
  @(negedge env.part_vif.clk);
  anchor = env.cycle();
  fork
    pin_update();
    port_irq_cycle(irq_rise);
  join
  pin_finish(error);
  if (error) blh_top_log::error("TAP write of IRQ_ENABLE refused");
  tap_offset = int'(irq_rise - anchor) - irq_latency;
  blh_top_log::info($sformatf("TAP update at the anchor lands with an APB write completing %0d cycles later",
                              tap_offset));
  env.apb.write(blh_top_regs::IRQ_ENABLE, 32'h0);
  env.wait_cycles(4);
  if (tap_offset < int'(APB_WRITE_CYCLES) + 1) begin
    blh_top_log::error($sformatf("TAP offset %0d leaves no room for the APB setup", tap_offset));
  end
endtask

// One TAP write and one APB write, the APB write completing offset cycles
// after the TAP write lands
task same_cycle_trial(int tap_offset, int offset, bit [15:0] apb_addr, bit [31:0] apb_value,
                      bit [31:0] tap_value, output bit tap_error);
  longint unsigned anchor;
  longint unsigned apb_done;
  pin_regacc_request(2'd2, blh_top_regs::HOLD_LIMIT, tap_value);
  @(negedge env.part_vif.clk);
  anchor = env.cycle();
  fork
    pin_update();
    begin
      bit [31:0] unused;
      bit error;
      env.wait_cycles(tap_offset + offset - APB_WRITE_CYCLES);
      env.apb.transfer(1, apb_addr, apb_value, 4'hF, unused, error, 0, 1);
      if (error) blh_top_log::error($sformatf("APB write of %h refused", apb_addr));
    end
    port_apb_write_cycle(apb_done);
  join
  if (int'(apb_done - anchor) != tap_offset + offset) begin
    blh_top_log::error($sformatf("APB write completed %0d cycles after the anchor, wanted %0d",
                                 apb_done - anchor, tap_offset + offset));
  end
  pin_finish(tap_error);
endtask

// Clear the lock and every register with a warm reset
task warm_reset_unlock();
  env.part_vif.rst_n = 1'b0;
  env.wait_cycles(20);
  env.part_vif.rst_n = 1'b1;
  env.wait_cycles(20);
  env.apb.read_check(blh_top_regs::LOCK, 32'h0, 32'h1, "LOCK after rst_n");
endtask

task apb_tap_same_cycle();
  int tap_offset;
  bit tap_error;
  bit [31:0] word;

  program_globals();
  pins_take();
  pin_trst(1'b0);
  #100ns;
  env.tap.vif.remote_tms = 1'b1;
  #10ns;
  pin_trst(1'b1);
  pin_idle_from_reset();
  env.apb.strict_waits = 1;

  // Place the TAP write in clk cycles from the ports
  set_irq_done();
  calibrate_tap_write(tap_offset);

  // Same register: APB first and TAP second in one cycle, so the TAP value stays
  for (int offset = -1; offset <= 1; offset++) begin
    bit [31:0] apb_value = 32'hA000_0000 | 32'(offset + 1);
    bit [31:0] tap_value = 32'hB000_0000 | 32'(offset + 1);
    same_cycle_trial(tap_offset, offset, blh_top_regs::HOLD_LIMIT, apb_value, tap_value,
                     tap_error);
    if (tap_error) blh_top_log::error($sformatf("TAP write refused at offset %0d", offset));
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    blh_top_log::info($sformatf("offset %0d: HOLD_LIMIT %h", offset, word));
    blh_top_log::check($sformatf("HOLD_LIMIT with the APB write %0d cycles after the TAP write",
                                 offset), word, (offset <= 0) ? tap_value : apb_value);
  end

  // The lock set by APB in the same cycle refuses the TAP write
  for (int offset = -1; offset <= 1; offset++) begin
    bit [31:0] tap_value = 32'hC000_0000 | 32'(offset + 1);
    bit refused = (offset >= 0);
    same_cycle_trial(tap_offset, -offset, blh_top_regs::LOCK, 32'h4C4F_434B, tap_value,
                     tap_error);
    env.apb.read(blh_top_regs::HOLD_LIMIT, word);
    blh_top_log::info($sformatf("lock %0d cycles ahead: TAP error %0b, HOLD_LIMIT %h", offset,
                                tap_error, word));
    blh_top_log::check($sformatf("TAP error with the lock set %0d cycles ahead", offset),
                       tap_error, refused);
    blh_top_log::check($sformatf("HOLD_LIMIT with the lock set %0d cycles ahead", offset), word,
                       refused ? 32'hFFFF_FFFF : tap_value);
    warm_reset_unlock();
  end

  pins_release();
  env.apb.write(blh_top_regs::HOLD_LIMIT, 32'hFFFF_FFFF);
  env.wait_cycles(20);
  env.sm.dones.delete();
endtask
