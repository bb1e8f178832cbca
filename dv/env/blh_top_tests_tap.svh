// TAP register-access tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_tap(output bit handled);
  handled = 1;
  case (name)
    "tap_regs": tap_regs();
    "tap_trst_stop": tap_trst_stop();
    "tap_openocd": tap_openocd();
    "tap_pause": tap_pause();
    default: handled = 0;
  endcase
endtask

// ---------------------------------------------------------------------------
// Pin-level TAP driver
// ---------------------------------------------------------------------------

localparam int unsigned TAP_TLR = 0;
localparam int unsigned TAP_RTI = 1;
localparam int unsigned TAP_SHIFT_DR = 4;
localparam int unsigned TAP_EXIT1_DR = 5;
localparam int unsigned TAP_UPDATE_DR = 8;
localparam int unsigned TAP_SHIFT_IR = 11;
localparam bit [31:0] TAP_IDCODE = 32'h1B1E_0001;
localparam bit [15:0] REG_LOG_STALL_LIMIT = 16'h0048;

int unsigned pin_state;
bit [3:0] pin_ir;
int unsigned pin_tdo_en_errors;

// Take the TAP pins from the agent with tck low
task pins_take();
  env.tap.vif.tck_run = 1'b0;
  #30ns;
  env.tap.vif.remote_tck = 1'b0;
  env.tap.vif.remote_tms = 1'b0;
  env.tap.vif.remote_tdi = 1'b0;
  env.tap.vif.remote_trst_n = 1'b1;
  env.tap.vif.remote = 1'b1;
  pin_state = TAP_RTI;
  pin_ir = env.tap.current_ir;
endtask

// Hand the pins back in Run-Test/Idle
task pins_release();
  if (pin_state != TAP_RTI) blh_top_log::error($sformatf("TAP handed back in state %0d", pin_state));
  env.tap.vif.remote_tck = 1'b0;
  #10ns;
  env.tap.vif.remote = 1'b0;
  env.tap.current_ir = pin_ir;
endtask

// Take one tck cycle at 50 MHz; tck is low before and after
task pin_tick(bit tms, bit tdi, output bit tdo);
  bit shifting = (pin_state == TAP_SHIFT_DR) || (pin_state == TAP_SHIFT_IR);
  env.tap.vif.remote_tms = tms;
  env.tap.vif.remote_tdi = tdi;
  #10ns;
  tdo = env.tap.vif.tdo;

  // Check tdo_en against the followed state
  if (env.tap.vif.remote_trst_n && env.tap.vif.tdo_en !== shifting) begin
    pin_tdo_en_errors++;
    if (pin_tdo_en_errors <= 4) begin
      blh_top_log::error($sformatf("tdo_en %b in TAP state %0d", env.tap.vif.tdo_en, pin_state));
    end
  end
  env.tap.vif.remote_tck = 1'b1;
  if (env.tap.vif.remote_trst_n) pin_state = blh_tap_agent::next_state(pin_state, tms);
  #10ns;
  env.tap.vif.remote_tck = 1'b0;
endtask

task pin_tms(bit tms);
  bit tdo;
  pin_tick(tms, 1'b0, tdo);
endtask

// Drive trst_n; asserting it puts the followed state in Test-Logic-Reset
task pin_trst(bit level);
  env.tap.vif.remote_trst_n = level;
  if (!level) begin
    pin_state = TAP_TLR;
    pin_ir = blh_tap_agent::IR_IDCODE;
  end
endtask

// Go from Test-Logic-Reset to Run-Test/Idle
task pin_idle_from_reset();
  if (pin_state == TAP_TLR) pin_tms(0);
endtask

// Shift width bits from Shift-xR, the last one leaving to Exit1-xR
task pin_shift(int unsigned width, bit [63:0] data_in, output bit [63:0] data_out);
  bit tdo;
  data_out = '0;
  for (int unsigned i = 0; i < width; i++) begin
    pin_tick(i == width - 1, data_in[i], tdo);
    data_out[i] = tdo;
  end
endtask

// Load the instruction register from Run-Test/Idle
task pin_ir_scan(bit [3:0] ir, output bit [3:0] captured);
  bit [63:0] out;
  pin_tms(1);
  pin_tms(1);
  pin_tms(0);
  pin_tms(0);
  pin_shift(4, 64'(ir), out);
  pin_tms(1);
  pin_tms(0);
  captured = out[3:0];
  pin_ir = ir;
endtask

// Shift a data register from Run-Test/Idle and stop in Exit1-DR
task pin_dr_to_exit(int unsigned width, bit [63:0] data_in, output bit [63:0] data_out);
  pin_tms(1);
  pin_tms(0);
  pin_tms(0);
  pin_shift(width, data_in, data_out);
endtask

// Leave Exit1-DR through Update-DR to Run-Test/Idle
task pin_update();
  pin_tms(1);
  pin_tms(0);
endtask

task pin_dr_scan(int unsigned width, bit [63:0] data_in, output bit [63:0] data_out);
  pin_dr_to_exit(width, data_in, data_out);
  pin_update();
endtask

// Read IDCODE from Test-Logic-Reset or Run-Test/Idle without an IR scan
task pin_check_idcode(string what);
  bit [63:0] out;
  pin_idle_from_reset();
  pin_dr_scan(32, 0, out);
  blh_top_log::check({"IDCODE ", what}, out[31:0], TAP_IDCODE);
endtask

// Shift a REGACC request and stop in Exit1-DR before its update
task pin_regacc_request(bit [1:0] op, bit [15:0] addr, bit [31:0] data);
  bit [3:0] captured;
  bit [63:0] request;
  bit [63:0] unused;
  pin_idle_from_reset();
  if (pin_ir != blh_tap_agent::IR_REGACC) begin
    pin_ir_scan(blh_tap_agent::IR_REGACC, captured);
    blh_top_log::check("IR capture", captured, 4'b0001);
  end
  request = '0;
  request[1:0] = op;
  request[17:2] = addr;
  request[49:18] = data;
  pin_dr_to_exit(50, request, unused);
endtask

// Capture REGACC status until done and not busy
task pin_regacc_status(output bit [31:0] rdata, output bit error, output bit core_in_reset);
  bit [63:0] status;
  int unsigned polls = 0;
  do begin
    repeat (4) pin_tms(0);
    pin_dr_scan(50, 0, status);
    polls++;
  end while ((status[3] || !status[0]) && polls < 64);
  if (polls >= 64) blh_top_log::error($sformatf("TAP status %h after %0d polls", status[3:0], polls));
  if (status[17:4] != 0) blh_top_log::error($sformatf("TAP status bits 17:4 are %h", status[17:4]));
  rdata = status[49:18];
  error = status[1];
  core_in_reset = status[2];
endtask

// One whole REGACC access through the pins
task pin_regacc(bit [1:0] op, bit [15:0] addr, bit [31:0] data, output bit [31:0] rdata,
                output bit error, output bit core_in_reset);
  pin_regacc_request(op, addr, data);
  pin_update();
  pin_regacc_status(rdata, error, core_in_reset);
endtask

// Stop tck low for a number of clk cycles
task pin_stop(int unsigned cycles);
  env.wait_cycles(cycles);
  #($urandom % 1000 * 1ps);
endtask

// ---------------------------------------------------------------------------
// Register access through REGACC
// ---------------------------------------------------------------------------

// TAP write with an expected error flag, then the value seen over APB
task tap_write_check(bit [15:0] addr, bit [31:0] data, bit expect_error, bit [31:0] apb_expected,
                     bit [31:0] mask, string what);
  env.tap.write(addr, data, expect_error);
  env.apb.read_check(addr, apb_expected, mask, what);
endtask

task tap_read_check(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what,
                    bit expect_error = 0);
  bit [31:0] word;
  env.tap.read(addr, word, expect_error);
  if ((word & mask) != (expected & mask)) begin
    blh_top_log::error($sformatf(
                       "TAP read %h (%s): %h, expected %h under mask %h", addr, what, word, expected, mask
                       ));
  end
endtask

// Pend a request that the scheduler passes over, then cancel it, so IRQ_STATUS.done sets
task tap_done_event(int unsigned p);
  blh_top_done_t done;
  bit seen;
  env.tap.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.tap.write(blh_top_regs::CMD_START, 32'h1 << p);
  tap_read_check(blh_top_regs::PENDING, 32'h1 << p, '1, "PENDING after CMD_START over TAP");
  env.tap.write(blh_top_regs::CMD_ABORT, 32'h1 << p);
  env.wait_done(p, 2000, done, seen);
  if (seen) blh_top_log::check("sm_result of a cancelled request", done.result, MODEL_ABORTED);
  env.tap.write(blh_top_regs::UPDATE_MASK, 0);
endtask

// Every register class through REGACC, TAP against APB, table staging and the lock
task tap_regs();
  int unsigned p = GENERIC_PART;
  int unsigned q = PARTS - 1;
  bit [31:0] part_mask = (PARTS >= 32) ? '1 : ((32'h1 << PARTS) - 1);
  bit [31:0] capture_reset = 0;
  bit [31:0] stagger_reset = 0;
  bit [31:0] word;
  blh_interval_entry entry_a;
  blh_interval_entry entry_b;

  env.apb.strict_waits = 1;
  env.tap.reset();
  for (int unsigned d = 0; d < DOMAINS; d++) begin
    capture_reset[3*d+:3] = 3'd1;
    stagger_reset[4*d+:4] = 4'(d);
  end

  // Read-only registers
  blh_top_log::info("read-only registers over TAP");
  tap_read_check(blh_top_regs::ID, 32'h424C_0100, '1, "ID");
  tap_read_check(blh_top_regs::CHAINS, CHAINS, '1, "CHAINS");
  tap_read_check(blh_top_regs::window(p, blh_top_regs::RESULT), 32'h0F, '1, "RESULT");
  tap_read_check(blh_top_regs::COUNTED, 32'hFFFF_0000, '1, "COUNTED");
  tap_write_check(blh_top_regs::ID, 32'h0, 1, 32'h424C_0100, '1, "ID after a TAP write");
  tap_write_check(blh_top_regs::window(p, blh_top_regs::STATUS), 32'hFF, 1, 32'h0, '1,
                  "STATUS after a TAP write");

  // Unmapped addresses
  blh_top_log::info("unmapped addresses over TAP");
  tap_read_check(16'h000C, 0, 0, "unmapped", 1);
  env.tap.write(blh_top_regs::table_part(p, 0, 'h14), 32'h1, 1);

  // Configuration and read-write registers, unused bits read as 0
  blh_top_log::info("configuration and read-write registers over TAP");
  tap_read_check(blh_top_regs::BUDGET, 32'hFFFF, '1, "BUDGET reset value");
  tap_write_check(blh_top_regs::BUDGET, 32'hABCD_0123, 0, 32'h0123, '1, "BUDGET");
  tap_write_check(blh_top_regs::part_cost(q), 32'hFFFF_FFFF, 0, 32'h3FF, '1, "PART_COST");
  tap_write_check(blh_top_regs::KEYON_MASK, 32'hFFFF_FFFF, 0, part_mask, '1, "KEYON_MASK");
  tap_write_check(blh_top_regs::QUIESCE_TIMEOUT, 32'h1234_5678, 0, 32'h5678, '1,
                  "QUIESCE_TIMEOUT");
  tap_write_check(blh_top_regs::IRQ_ENABLE, 32'h1F, 0, 32'h1F, '1, "IRQ_ENABLE");
  tap_read_check(blh_top_regs::window(p, 'h04), 32'h11, '1, "TIMING reset value");
  tap_read_check(blh_top_regs::window(p, 'h08), capture_reset, '1, "CAPTURE reset value");
  tap_read_check(blh_top_regs::window(p, 'h0C), stagger_reset, '1, "STAGGER reset value");
  tap_write_check(blh_top_regs::window(p, blh_top_regs::RUN_CTRL), 32'h0003_0137, 0,
                  32'h0003_0137, '1, "RUN_CTRL");
  tap_write_check(blh_top_regs::window(p, 'h40), 32'hA5A5_0F0F, 0, 32'hA5A5_0F0F, '1,
                  "CHAIN_MASK word 0");
  tap_write_check(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'hC0FF_EE11, 0,
                  32'hC0FF_EE11, '1, "EXPECTED_CRC");
  tap_read_check(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'hC0FF_EE11, '1,
                 "EXPECTED_CRC read back over TAP");

  // Write-only commands read 0, and W1C status
  blh_top_log::info("commands and W1C status over TAP");
  tap_read_check(blh_top_regs::CMD_START, 0, '1, "CMD_START reads 0");
  tap_read_check(blh_top_regs::FAILLOG_POP, 0, '1, "FAILLOG_POP reads 0");
  tap_done_event(p);
  tap_read_check(blh_top_regs::IRQ_STATUS, 32'h1, 32'h1F, "IRQ_STATUS.done");
  env.wait_cycles(4);
  if (!env.sm.vif.irq) blh_top_log::error("irq low with IRQ_STATUS.done enabled");
  env.tap.write(blh_top_regs::IRQ_STATUS, 32'h1);
  env.apb.read_check(blh_top_regs::IRQ_STATUS, 32'h0, 32'h1F, "IRQ_STATUS after a W1C over TAP");
  env.wait_cycles(4);
  if (env.sm.vif.irq) blh_top_log::error("irq high after the W1C over TAP");

  // Table entries staged and committed over TAP
  blh_top_log::info("table entries over TAP");
  entry_a = new(blh_top_run::random64(), blh_top_run::random64(), 17, 8'h5A, 1, 4'h3);
  env.write_entry(p, 2, entry_a, 1);
  for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
    env.apb.read_check(blh_top_regs::table_part(p, 2, offset), entry_a.part_word(offset), '1,
                       "table part written over TAP");
    tap_read_check(blh_top_regs::table_part(p, 2, offset), entry_a.part_word(offset), '1,
                   "table part read over TAP");
  end

  // A commit with parts of another entry, or with parts missing, is refused
  env.apb.read(blh_top_regs::table_part(p, 3, 'h00), word);
  env.tap.write(blh_top_regs::table_part(p, 3, 'h00), 32'h1111_1111);
  env.tap.write(blh_top_regs::table_part(p, 3, 'h04), 32'h2222_2222);
  env.tap.write(blh_top_regs::table_part(p, 3, 'h08), 32'h3333_3333);
  env.tap.write(blh_top_regs::table_part(p, 3, 'h0C), 32'h4444_4444);
  env.tap.write(blh_top_regs::table_part(p, 2, 'h10), 32'h0000_0001, 1);
  tap_read_check(blh_top_regs::table_part(p, 2, 'h10), entry_a.part_word('h10), '1,
                 "CONTROL after a mismatched commit");
  env.tap.write(blh_top_regs::table_part(p, 3, 'h10), 32'h0000_0001, 1);
  env.apb.read_check(blh_top_regs::table_part(p, 3, 'h00), word, '1,
                     "SEED_LO after a refused commit");

  // APB and TAP part-writes to different entries interleave (DR-11)
  blh_top_log::info("APB and TAP part-writes interleaved");
  for (int unsigned delay = 0; delay < 6; delay++) begin
    entry_a = new(blh_top_run::random64(), blh_top_run::random64(), 1 + delay, 8'(delay), 0, 0);
    entry_b = new(blh_top_run::random64(), blh_top_run::random64(), 100 + delay, 8'h81, 1, 0);
    for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
      fork
        env.tap.write(blh_top_regs::table_part(q, 5, offset), entry_b.part_word(offset));
        begin
          bit [31:0] unused;
          bit error;
          @(env.tap.update_done);
          env.wait_cycles(delay);
          env.apb.transfer(1, blh_top_regs::table_part(q, 4, offset), entry_a.part_word(offset),
                           4'hF, unused, error, 0);
          if (error) blh_top_log::error($sformatf("APB table part %h refused", offset));
        end
      join
    end
    for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
      env.apb.read_check(blh_top_regs::table_part(q, 4, offset), entry_a.part_word(offset), '1,
                         $sformatf("APB entry with TAP interleaved, delay %0d", delay));
      env.apb.read_check(blh_top_regs::table_part(q, 5, offset), entry_b.part_word(offset), '1,
                         $sformatf("TAP entry with APB interleaved, delay %0d", delay));
    end
  end

  // APB stages an entry and TAP commits it: refused, and APB's parts stay staged
  entry_a = new(blh_top_run::random64(), blh_top_run::random64(), 9, 8'h11, 0, 0);
  for (int unsigned offset = 0; offset < 'h10; offset += 4) begin
    env.apb.write(blh_top_regs::table_part(q, 6, offset), entry_a.part_word(offset));
  end
  env.tap.write(blh_top_regs::table_part(q, 6, 'h10), entry_a.part_word('h10), 1);
  env.apb.write(blh_top_regs::table_part(q, 6, 'h10), entry_a.part_word('h10));
  for (int unsigned offset = 0; offset <= 'h10; offset += 4) begin
    tap_read_check(blh_top_regs::table_part(q, 6, offset), entry_a.part_word(offset), '1,
                   "entry staged over APB after a refused TAP commit");
  end

  // APB and TAP on different registers, then on the same one
  blh_top_log::info("APB and TAP writes swept against each other");
  for (int unsigned delay = 0; delay < 6; delay++) begin
    bit [31:0] tap_value = 32'h0000_0100 | delay;
    bit [31:0] apb_value = 32'h00AB_0000 | delay;
    fork
      env.tap.write(blh_top_regs::part_cost(p), tap_value);
      begin
        bit [31:0] unused;
        bit error;
        @(env.tap.update_done);
        env.wait_cycles(delay);
        env.apb.transfer(1, blh_top_regs::RERUN_LIMIT, apb_value, 4'hF, unused, error, 0);
        if (error) blh_top_log::error("APB write of RERUN_LIMIT refused");
      end
    join
    env.apb.read_check(blh_top_regs::part_cost(p), tap_value, '1, "TAP write beside APB");
    env.apb.read_check(blh_top_regs::RERUN_LIMIT, apb_value, '1, "APB write beside TAP");
  end

  // Commands from both ports in a sweep both take effect
  for (int unsigned delay = 0; delay < 5; delay++) begin
    env.apb.write(blh_top_regs::UPDATE_MASK, (32'h1 << p) | (32'h1 << q));
    fork
      env.tap.write(blh_top_regs::CMD_START, 32'h1 << q);
      begin
        bit [31:0] unused;
        bit error;
        @(env.tap.update_done);
        env.wait_cycles(delay);
        env.apb.transfer(1, blh_top_regs::CMD_START, 32'h1 << p, 4'hF, unused, error, 0);
      end
    join
    env.apb.read_check(blh_top_regs::PENDING, (32'h1 << p) | (32'h1 << q), '1,
                       $sformatf("PENDING after CMD_START from both ports, delay %0d", delay));
    env.apb.write(blh_top_regs::CMD_ABORT, (32'h1 << p) | (32'h1 << q));
    env.apb.write(blh_top_regs::UPDATE_MASK, 0);
    env.wait_cycles(40);
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, "PENDING after the aborts");
  end
  env.wait_cycles(40);
  env.sm.dones.delete();

  // Same register, both ports; the sweep leaves HOLD_LIMIT at its reset value
  apb_tap_same_register();

  // Lock over APB: the TAP cannot write at all, APB keeps tables and EXPECTED_CRC
  blh_top_log::info("lock");
  env.apb.write(blh_top_regs::BUDGET, 32'h77);
  env.apb.write(blh_top_regs::LOCK, 32'h4C4F_434B);
  env.apb.read_check(blh_top_regs::LOCK, 32'h1, 32'h1, "LOCK after the key");
  tap_write_check(blh_top_regs::BUDGET, 32'h55, 1, 32'h77, '1, "BUDGET after a locked TAP write");
  env.apb.write(blh_top_regs::BUDGET, 32'h55, 1);
  env.apb.read_check(blh_top_regs::BUDGET, 32'h77, '1, "BUDGET after a locked APB write");
  tap_read_check(blh_top_regs::LOCK, 32'h1, 32'h1, "LOCK over TAP");
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'hC0FF_EE11);
  tap_write_check(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'h1234_5678, 1,
                  32'hC0FF_EE11, '1, "EXPECTED_CRC after a locked TAP write");
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'h8765_4321);
  tap_read_check(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), 32'h8765_4321, '1,
                 "EXPECTED_CRC written over APB while locked");
  env.tap.write(blh_top_regs::table_part(p, 7, 'h00), 32'h1, 1);
  env.tap.write(blh_top_regs::IRQ_STATUS, 32'h1F, 1);
  tap_read_check(blh_top_regs::BUDGET, 32'h77, '1, "BUDGET read over TAP while locked");

  // Only a reset clears the lock
  blh_top_log::info("warm reset clears the lock");
  env.part_vif.rst_n = 1'b0;
  env.wait_cycles(20);
  env.part_vif.rst_n = 1'b1;
  env.wait_cycles(20);
  tap_read_check(blh_top_regs::LOCK, 32'h0, 32'h1, "LOCK after rst_n");
  tap_write_check(blh_top_regs::BUDGET, 32'h66, 0, 32'h66, '1, "BUDGET over TAP after the unlock");
  env.tap.stop();
  env.apb.strict_waits = 1;
endtask

// ---------------------------------------------------------------------------
// trst_n in mid-access and tck stopped in every state
// ---------------------------------------------------------------------------

// Write over the pins and assert trst_n a number of picoseconds after the
// rising tck edge into Update-DR, or after the one that leaves it; the access
// must happen once or not at all
task trst_during_write(int unsigned offset_ps, bit leave_update, bit [31:0] old_value,
                       bit [31:0] new_value, output bit landed);
  bit [31:0] word;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;

  pin_regacc_request(2'd2, REG_LOG_STALL_LIMIT, new_value);
  if (leave_update) pin_tms(1);

  // Take the edge by hand, so trst_n can fall while tck is high
  env.tap.vif.remote_tms = !leave_update;
  #10ns;
  env.tap.vif.remote_tck = 1'b1;
  if (offset_ps < 10_000) begin
    #(offset_ps * 1ps);
    pin_trst(0);
    #((10_000 - offset_ps) * 1ps);
    env.tap.vif.remote_tck = 1'b0;
  end else begin
    #10ns;
    env.tap.vif.remote_tck = 1'b0;
    #((offset_ps - 10_000) * 1ps);
    pin_trst(0);
  end
  env.wait_cycles(3);
  pin_trst(1);

  // Check the register over APB
  env.apb.read(REG_LOG_STALL_LIMIT, word);
  landed = (word == new_value);
  if (word != old_value && word != new_value) begin
    blh_top_log::error($sformatf(
                       "LOG_STALL_LIMIT %h after trst_n in mid-write, old %h new %h",
                       word,
                       old_value,
                       new_value
                       ));
  end
  if (leave_update && offset_ps >= 50_000 && !landed) begin
    blh_top_log::error($sformatf("write sent %0d ps before trst_n was lost", offset_ps));
  end

  // The next access starts at once from Test-Logic-Reset
  pin_check_idcode("after trst_n in mid-access");
  if (FULL_SIZE) begin
    pin_regacc(2'd1, REG_LOG_STALL_LIMIT, 0, rdata, error, core_in_reset);
    blh_top_log::check("TAP read after trst_n error", error, 0);
    blh_top_log::check("TAP read after trst_n", rdata, word);
  end
endtask

task tap_trst_stop();
  bit [31:0] value;
  bit [31:0] word;
  bit [31:0] rdata;
  bit [63:0] out;
  bit [3:0] captured;
  bit error;
  bit core_in_reset;
  bit landed;
  int unsigned landed_count = 0;
  int unsigned trials = 0;
  int unsigned offsets[$] = '{
      0, 400, 800, 1200, 1600, 2000, 2500, 3000, 3500, 4000, 5000, 6500, 8000, 12_000, 20_000,
      50_000, 100_000
  };
  int unsigned stop_cycles = FULL_SIZE ? 1500 : 200;

  env.apb.strict_waits = 1;
  env.tap.reset();
  pins_take();
  if (!FULL_SIZE) offsets = '{0, 400, 800, 1600, 50_000};

  // trst_n at every delay after an update, stopped in Update-DR or after it
  blh_top_log::info("trst_n in mid-access");
  value = 32'h0100;
  for (int unsigned leave_update = 0; leave_update < 2; leave_update++) begin
    foreach (offsets[i]) begin
      bit [31:0] next_value = (value + 32'h0101) & 32'hFFFF;
      string edge_name = "into";
      string outcome = "dropped";
      if (!FULL_SIZE && !leave_update && offsets[i] != 0 && offsets[i] != 50_000) continue;
      trst_during_write(offsets[i], leave_update, value, next_value, landed);
      if (leave_update) edge_name = "leaving";
      if (landed) outcome = "landed";
      blh_top_log::info($sformatf(
                        "trst_n %0d ps after the tck edge %s Update-DR: write %s",
                        offsets[i],
                        edge_name,
                        outcome
                        ));
      if (landed) begin
        value = next_value;
        landed_count++;
      end
      trials++;
    end
  end
  blh_top_log::info($sformatf("%0d of %0d writes cut by trst_n landed", landed_count, trials));
  if (landed_count == 0) blh_top_log::error("no write sent before trst_n ever landed");

  // tck stopped in every state of one access, APB reading and writing meanwhile
  blh_top_log::info($sformatf("tck stopped for %0d cycles in every TAP state", stop_cycles));
  pin_trst(0);
  #20ns;
  pin_trst(1);
  pin_stop(stop_cycles);  // Test-Logic-Reset
  env.apb.read_check(REG_LOG_STALL_LIMIT, value, '1, "stopped in Test-Logic-Reset");
  pin_tms(0);
  pin_stop(stop_cycles);  // Run-Test/Idle

  // Visit the IR states on the way to REGACC
  pin_tms(1);
  pin_stop(stop_cycles);  // Select-DR-Scan
  pin_tms(1);
  pin_stop(stop_cycles);  // Select-IR-Scan
  pin_tms(0);
  pin_stop(stop_cycles);  // Capture-IR
  pin_tms(0);
  pin_stop(stop_cycles);  // Shift-IR
  pin_shift(2, 64'(blh_tap_agent::IR_REGACC), out);
  captured[1:0] = out[1:0];
  pin_stop(stop_cycles);  // Exit1-IR
  pin_tms(0);
  pin_stop(stop_cycles);  // Pause-IR
  pin_tms(1);
  pin_stop(stop_cycles);  // Exit2-IR
  pin_tms(0);
  pin_stop(stop_cycles);  // Shift-IR again
  pin_shift(2, 64'(blh_tap_agent::IR_REGACC >> 2), out);
  captured[3:2] = out[1:0];
  blh_top_log::check("IR capture with tck stops", captured, 4'b0001);
  pin_tms(1);
  pin_stop(stop_cycles);  // Update-IR
  pin_ir = blh_tap_agent::IR_REGACC;
  pin_tms(0);

  // Visit the DR states with a write, APB writing the same register in mid-shift
  begin
    bit [63:0] request = '0;
    bit [31:0] apb_value = 32'h0ABC;
    bit [31:0] tap_value = 32'h5A5A;
    request[1:0] = 2'd2;
    request[17:2] = REG_LOG_STALL_LIMIT;
    request[49:18] = tap_value;
    pin_tms(1);
    pin_stop(stop_cycles);  // Select-DR-Scan
    pin_tms(0);
    pin_stop(stop_cycles);  // Capture-DR
    pin_tms(0);
    pin_stop(stop_cycles);  // Shift-DR
    pin_shift(20, request, out);
    pin_stop(stop_cycles);  // Exit1-DR
    env.apb.write(REG_LOG_STALL_LIMIT, apb_value);
    pin_tms(0);
    pin_stop(stop_cycles);  // Pause-DR
    env.apb.read_check(REG_LOG_STALL_LIMIT, apb_value, '1, "APB write with the TAP in Pause-DR");
    pin_tms(1);
    pin_stop(stop_cycles);  // Exit2-DR
    pin_tms(0);
    pin_stop(stop_cycles);  // Shift-DR again
    pin_shift(30, request >> 20, out);
    pin_stop(stop_cycles);  // Exit1-DR
    env.apb.read_check(REG_LOG_STALL_LIMIT, apb_value, '1, "TAP in Exit1-DR before its update");
    pin_tms(1);
    pin_stop(stop_cycles);  // Update-DR
    env.apb.read(REG_LOG_STALL_LIMIT, word);
    if (word != apb_value && word != tap_value) begin
      blh_top_log::error($sformatf("LOG_STALL_LIMIT %h with the TAP stopped in Update-DR", word));
    end
    pin_tms(0);
    pin_stop(stop_cycles);  // Run-Test/Idle
    env.apb.read_check(REG_LOG_STALL_LIMIT, tap_value, '1, "TAP write with tck stopped after it");
    value = tap_value;
  end

  // Capture the status with a stop in Capture-DR, then poll to the end
  repeat (4) pin_tms(0);
  pin_tms(1);
  pin_tms(0);
  pin_stop(stop_cycles);  // Capture-DR of the status
  pin_tms(0);
  pin_shift(50, 0, out);
  pin_update();
  blh_top_log::check("status error after stops", out[1], 0);
  if (!out[0] && !out[3]) blh_top_log::error("status neither done nor busy after the write");
  pin_regacc_status(rdata, error, core_in_reset);
  blh_top_log::check("status error of the write after stops", error, 0);
  pin_regacc(2'd1, REG_LOG_STALL_LIMIT, 0, rdata, error, core_in_reset);
  blh_top_log::check("TAP read after the stops", rdata, value);

  // A read with tck stopped between its update and its status
  pin_regacc_request(2'd1, blh_top_regs::ID, 0);
  pin_update();
  pin_stop(stop_cycles);
  pin_regacc_status(rdata, error, core_in_reset);
  blh_top_log::check("ID read with tck stopped before the status", rdata, 32'h424C_0100);
  pins_release();
  env.apb.write(REG_LOG_STALL_LIMIT, 32'h0100);
  blh_top_log::info($sformatf("%0d tdo_en mismatches", pin_tdo_en_errors));
endtask

// OpenOCD drives the TAP over remote_bitbang
task tap_openocd();
  string cfg_path;
  string log_path;
  string command;
  string line;
  int port;
  int file;
  int unsigned commands;
  bit quit;
  bit passed = 0;
  bit [31:0] idcode;
  bit [31:0] word;

  if (!$value$plusargs("OPENOCD_CFG=%s", cfg_path)) cfg_path = "dv/tests/cases/blh_openocd.cfg";
  log_path = {out_dir, "/openocd.log"};

  // Check the agent's own IDCODE scan first
  env.tap.reset();
  env.tap.read_idcode(idcode);
  blh_top_log::check("IDCODE from the TAP agent", idcode, 32'h1B1E_0001);
  env.tap.write(blh_top_regs::part_cost(2), 32'h0000_0235);
  env.tap.read(blh_top_regs::part_cost(2), word);
  blh_top_log::check("PART_COST written and read by the TAP agent", word, 32'h0000_0235);
  env.apb.read_check(blh_top_regs::part_cost(2), 32'h0000_0235, '1, "PART_COST written over TAP");

  // Repeat with tck stopped at random points, as OpenOCD's adapter stops it
  env.tap.stop_tck = 1;
  for (int unsigned i = 0; i < 4; i++) begin
    bit [31:0] value = 32'h0000_0100 | (32'h11 * (i + 1));
    env.tap.write(blh_top_regs::part_cost(3), value);
    env.tap.read(blh_top_regs::part_cost(3), word);
    blh_top_log::check("PART_COST over TAP with tck stops", word, value);
    env.apb.read_check(blh_top_regs::part_cost(3), value, '1,
                       "PART_COST written over TAP with tck stops");
  end
  env.tap.stop_tck = 0;

  // Pulse trst_n after an access with tck stopped, then write at once
  env.tap.stop();
  env.wait_cycles(20);
  env.tap.reset();
  env.tap.read_idcode(idcode);
  blh_top_log::check("IDCODE after trst_n", idcode, 32'h1B1E_0001);
  env.tap.write(blh_top_regs::part_cost(3), 32'h0000_0377);
  env.apb.read_check(blh_top_regs::part_cost(3), 32'h0000_0377, '1,
                     "PART_COST written over TAP just after trst_n");
  env.tap.stop();

  // Start OpenOCD against the DPI-C server
  env.tap.trace = $test$plusargs("TAP_TRACE");
  port = blh_rbb_open(0);
  if (port <= 0) begin
    blh_top_log::error("remote_bitbang server could not listen on 127.0.0.1");
    return;
  end
  command = $sformatf("openocd -c 'set BLH_PORT %0d' -f %s > %s 2>&1 &", port, cfg_path, log_path);
  blh_top_log::info($sformatf("remote_bitbang on 127.0.0.1:%0d, running %s", port, command));
  void'($system(command));
  env.tap.serve_remote(2_000_000, commands, quit);
  blh_rbb_close();
  blh_top_log::info($sformatf("OpenOCD sent %0d commands", commands));
  if (!quit) blh_top_log::error("OpenOCD did not close the connection");

  // Read OpenOCD's verdict from its log once it has exited
  void'($system("sleep 1"));
  file = $fopen(log_path, "r");
  if (file == 0) begin
    blh_top_log::error($sformatf("cannot read %s", log_path));
  end else begin
    while ($fgets(
        line, file
    )) begin
      if (line.len() > 4 && line.substr(0, 3) == "BLH ") $write("openocd: %s", line);
      if (line == "BLH OPENOCD PASS\n") passed = 1;
    end
    $fclose(file);
  end
  if (!passed) blh_top_log::error("OpenOCD did not report BLH OPENOCD PASS");

  // Check the value OpenOCD wrote over APB
  env.apb.read(blh_top_regs::HOLD_LIMIT, word);
  blh_top_log::check("HOLD_LIMIT written by OpenOCD, read over APB", word, 32'h5EED_B175);
endtask

// ---------------------------------------------------------------------------
// TAP pause states
// ---------------------------------------------------------------------------

// Step the TAP through a list of TMS values
task pin_walk(string path);
  foreach (path[i]) pin_tms(path[i] == "1");
endtask

// Shift bits of a register with TMS low, the last one optionally leaving
task pin_shift_part(int unsigned first, int unsigned count, bit [63:0] data_in, bit leave,
                    inout bit [63:0] data_out);
  bit tdo;
  for (int unsigned i = first; i < first + count; i++) begin
    pin_tick(leave && i == first + count - 1, data_in[i], tdo);
    data_out[i] = tdo;
  end
endtask

// Take every pause and exit-2 state and the arcs that ordinary scans skip,
// with scans split across the pauses that must still shift and update as one
task tap_pause();
  bit [63:0] data_out;
  bit [63:0] request;
  bit [31:0] rdata;
  bit error;
  bit core_in_reset;
  bit [31:0] value = 32'h0000_3A5C;

  pins_take();
  pin_trst(1'b0);
  #100ns;
  env.tap.vif.remote_tms = 1'b1;
  #10ns;
  pin_trst(1'b1);
  pin_idle_from_reset();

  // IDCODE through Capture-DR to Exit1-DR, a pause, then the whole shift
  blh_top_log::info("IDCODE scan with a pause before the shift");
  pin_walk("101010");
  data_out = '0;
  pin_shift_part(0, 32, 64'(0), 1, data_out);
  blh_top_log::check("IDCODE after a pause", data_out[31:0], TAP_IDCODE);

  // Leave through Pause-DR, Exit2-DR and Update-DR, then Select-IR to reset
  pin_walk("011111");
  if (pin_state != TAP_TLR) blh_top_log::error($sformatf("TAP state %0d, wanted reset", pin_state));
  pin_ir = blh_tap_agent::IR_IDCODE;
  pin_walk("0");

  // REGACC into IR, paused twice
  blh_top_log::info("REGACC instruction scan with pauses");
  pin_walk("1101010");
  data_out = '0;
  pin_shift_part(0, 3, 64'(blh_tap_agent::IR_REGACC), 1, data_out);
  pin_walk("01");
  if (pin_state != 14) blh_top_log::error($sformatf("TAP state %0d, wanted Exit2-IR", pin_state));
  pin_walk("0");
  pin_shift_part(3, 1, 64'(blh_tap_agent::IR_REGACC), 1, data_out);
  blh_top_log::check("IR capture across a pause", data_out[3:0], 4'b0001);
  pin_walk("0011");
  pin_ir = blh_tap_agent::IR_REGACC;

  // A REGACC write split by a pause, entered from Update-IR through Select-DR
  blh_top_log::info("REGACC write split by a pause");
  request = '0;
  request[1:0] = 2'd2;
  request[17:2] = REG_LOG_STALL_LIMIT;
  request[49:18] = value;
  pin_walk("100");
  pin_shift_part(0, 21, request, 1, data_out);
  pin_walk("0001");
  if (pin_state != TAP_EXIT1_DR + 2) begin
    blh_top_log::error($sformatf("TAP state %0d, wanted Exit2-DR", pin_state));
  end
  pin_walk("0");
  pin_shift_part(21, 29, request, 1, data_out);
  pin_walk("10");
  pin_regacc_status(rdata, error, core_in_reset);
  if (error || core_in_reset) blh_top_log::error("REGACC write split by a pause failed");
  env.apb.read_check(REG_LOG_STALL_LIMIT, value, '1, "LOG_STALL_LIMIT after a paused TAP write");
  pins_release();
  env.apb.write(REG_LOG_STALL_LIMIT, 32'h0100);
endtask
