// Top-level tests of the partition windows

task dispatch_access_window(output bit handled);
  handled = 1;
  if (name.len() < 14 || name.substr(0, 13) != "access_window_") begin
    handled = 0;
    return;
  end
  window_offsets(window_words);
  fork
    window_watch_waits();
  join_none
  case (name)
    "access_window_same_cycle": access_window_same_cycle();
    "access_window_rmw_snapshot": access_window_rmw_snapshot();
    "access_window_midrun": access_window_midrun();
    "access_window_warm_reset": access_window_warm_reset();
    "access_window_reset_values": access_window_reset_values();
    "access_window_lock_rmw": access_window_lock_rmw();
    default: handled = 0;
  endcase
  if (handled) window_report_waits();
endtask

// ---------------------------------------------------------------------------
// Window words, their fields and reset values
// ---------------------------------------------------------------------------

localparam int unsigned WINDOW_MASK_WORDS = CHAINS / 32;
localparam int unsigned WINDOW_WEIGHT_WORDS = CHAINS / 64;
localparam int unsigned WINDOW_LENGTH_BITS = $clog2(blh_build_pkg::MAX_CHAIN_LEN);
localparam int unsigned WINDOW_READ_WAITS = 2;
localparam int unsigned WINDOW_WRITE_WAITS = 1;
localparam bit [7:0] WINDOW_CHAIN_MASK = 8'h40;
localparam bit [7:0] WINDOW_WEIGHT = 8'h60;
localparam bit [31:0] WINDOW_LOCK_KEY = 32'h4C4F_434B;

// A partial-strobe write keeps the one wait state of every write
localparam int unsigned WINDOW_PARTIAL_WAITS = 1;

// Snapshot hold-off bounds, as the APB agent checks them
localparam int unsigned WINDOW_READ_BOUND = blh_apb_agent::HELD_READ_WAITS;
localparam int unsigned WINDOW_WRITE_BOUND = blh_apb_agent::HELD_WRITE_WAITS;

// Offsets either side of a meeting, fewer in the slow large build
localparam int WINDOW_SWEEP = FULL_SIZE ? 2 : 1;

// Cycles after both resets are high in which a transfer counts as meeting
// the reset: the latest thaw, that of a one-cycle pulse (11 + S cycles after
// the rise up to two reach stages, 9 + 2S beyond), and five cycles more
localparam int unsigned WINDOW_RESET_QUIET = 5 + ((blh_pkg::FABRIC_STAGES <= 2) ?
    11 + blh_pkg::FABRIC_STAGES : 9 + 2 * blh_pkg::FABRIC_STAGES);

int unsigned window_words[$];
bit [31:0] window_expect[PARTS][128];

// Every window word offset in the order the map lists them
function void window_offsets(ref int unsigned offsets[$]);
  offsets = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18};
  for (int unsigned w = 0; w < WINDOW_MASK_WORDS; w++) offsets.push_back(WINDOW_CHAIN_MASK + 4 * w);
  for (int unsigned w = 0; w < WINDOW_WEIGHT_WORDS; w++) offsets.push_back(WINDOW_WEIGHT + 4 * w);
endfunction

// Bits of a window word that store a field
function bit [31:0] window_field_mask(int unsigned offset);
  bit [31:0] mask = 0;
  if (offset >= WINDOW_CHAIN_MASK) return '1;
  case (offset)
    'h00: begin
      mask[2:0] = '1;
      mask[7:4] = '1;
      mask[10:8] = '1;
      for (int unsigned b = 0; b < WINDOW_LENGTH_BITS; b++) mask[16+b] = 1'b1;
    end
    'h04: mask[9:0] = '1;
    'h08: for (int unsigned b = 0; b < 3 * DOMAINS; b++) mask[b] = 1'b1;
    'h0C: for (int unsigned b = 0; b < 4 * DOMAINS; b++) mask[b] = 1'b1;
    'h10: for (int unsigned b = 0; b < 2 * DOMAINS; b++) mask[b] = 1'b1;
    'h14: begin
      mask[1:0] = '1;
      mask[5:4] = '1;
      mask[11:8] = '1;
    end
    default: mask = '1;
  endcase
  return mask;
endfunction

function bit [31:0] window_reset_value(int unsigned offset);
  bit [31:0] value = 0;
  case (offset)
    'h04: value = 32'h11;
    'h08: for (int unsigned d = 0; d < DOMAINS; d++) value[3*d+:3] = 3'd1;
    'h0C: for (int unsigned d = 0; d < DOMAINS; d++) value[4*d+:4] = 4'(d);
    default: value = 0;
  endcase
  return value;
endfunction

static function string window_word_name(int unsigned offset);
  if (offset >= WINDOW_WEIGHT) return $sformatf("WEIGHT[%0d]", (offset - WINDOW_WEIGHT) / 4);
  if (offset >= WINDOW_CHAIN_MASK) return $sformatf("CHAIN_MASK[%0d]", (offset - WINDOW_CHAIN_MASK) / 4);
  case (offset)
    'h00: return "RUN_CTRL";
    'h04: return "TIMING";
    'h08: return "CAPTURE";
    'h0C: return "STAGGER";
    'h10: return "RATIO";
    'h14: return "ATE";
    default: return "EXPECTED_CRC";
  endcase
endfunction

// Word after a write with byte strobes
static function bit [31:0] window_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
  bit [31:0] bytes = 0;
  for (int unsigned i = 0; i < 4; i++) if (strb[i]) bytes[8*i+:8] = 8'hFF;
  return (old & ~bytes) | (data & bytes);
endfunction

// Random stored value that differs from the reset value
function bit [31:0] window_random_value(int unsigned offset);
  bit [31:0] value;
  do value = $urandom & window_field_mask(offset); while (value == window_reset_value(offset));
  return value;
endfunction

// Run configuration of the reset window, checked against the reset values
function blh_run_config window_reset_config();
  blh_run_config cfg = new();
  cfg.divider = 1;
  cfg.chain_length = 1;
  cfg.intervals = 1;
  cfg.dead_pre = 1;
  cfg.dead_post = 1;
  cfg.se_depth = 0;
  foreach (window_words[i]) begin
    if (window_words[i] == blh_top_regs::EXPECTED_CRC) continue;
    if (cfg.reg_word(window_words[i]) != window_reset_value(window_words[i])) begin
      blh_top_log::error($sformatf("reset configuration gives %s %h, reset value %h",
                                   window_word_name(window_words[i]), cfg.reg_word(window_words[i]),
                                   window_reset_value(window_words[i])));
    end
  end
  return cfg;
endfunction

function void window_expect_reset(int unsigned p);
  foreach (window_words[i]) window_expect[p][window_words[i]] = window_reset_value(window_words[i]);
endfunction

// ---------------------------------------------------------------------------
// Longest PREADY wait
// ---------------------------------------------------------------------------

int unsigned window_longest[2];
bit [15:0] window_longest_addr[2];
int unsigned window_longest_reset_wait;
int unsigned window_transfers;

// Count the wait states of every APB transfer at the port, reads in entry 0
// and writes in entry 1, apart from those that meet a reset
task window_watch_waits();
  int unsigned waits = 0;
  int unsigned quiet = 0;
  bit met_reset = 0;
  forever begin
    @(negedge env.part_vif.clk);
    #1ps;
    if (!env.part_vif.rst_n || !env.part_vif.por_n) quiet = 0;
    else if (quiet < WINDOW_RESET_QUIET) quiet++;
    if (!env.apb.vif.PSEL) begin
      waits = 0;
      met_reset = 0;
      continue;
    end
    if (quiet < WINDOW_RESET_QUIET) met_reset = 1;
    if (!env.apb.vif.PENABLE) continue;
    if (!env.apb.vif.PREADY) begin
      waits++;
      continue;
    end
    window_transfers++;
    if (met_reset) begin
      if (waits > window_longest_reset_wait) window_longest_reset_wait = waits;
    end else if (waits > window_longest[env.apb.vif.PWRITE]) begin
      window_longest[env.apb.vif.PWRITE] = waits;
      window_longest_addr[env.apb.vif.PWRITE] = env.apb.vif.PADDR;
    end
    waits = 0;
    met_reset = 0;
  end
endtask

task window_report_waits();
  $display(
      "PREADY WAIT %s %s build: longest read %0d wait states (%h, bound %0d), longest write %0d (%h, bound %0d), %0d transfers, longest across a reset %0d",
      name, BUILD_NAME, window_longest[0], window_longest_addr[0], WINDOW_READ_BOUND,
      window_longest[1], window_longest_addr[1], WINDOW_WRITE_BOUND, window_transfers,
      window_longest_reset_wait);
  if (window_longest[0] > WINDOW_READ_BOUND) begin
    blh_top_log::error($sformatf("a read waited %0d cycles, above the bound of %0d",
                                 window_longest[0], WINDOW_READ_BOUND));
  end
  if (window_longest[1] > WINDOW_WRITE_BOUND) begin
    blh_top_log::error($sformatf("a write waited %0d cycles, above the bound of %0d",
                                 window_longest[1], WINDOW_WRITE_BOUND));
  end
endtask

// ---------------------------------------------------------------------------
// Access helpers
// ---------------------------------------------------------------------------

// Start an APB transfer at this falling edge; return its completion cycle
task window_transfer_now(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                         output bit [31:0] rdata, output bit error,
                         output longint unsigned done_at);
  longint unsigned start = env.cycle();
  env.apb.transfer(write, addr, data, strb, rdata, error, 0, 1);
  done_at = start + 1 + env.apb.last_waits;
endtask

// Read a window word over APB and compare it, optionally with its exact waits
task window_apb_check(int unsigned p, int unsigned offset, bit [31:0] expected, string what,
                      bit exact_waits = 1);
  bit [31:0] data;
  bit error;
  env.apb.transfer(0, blh_top_regs::window(p, offset), 0, 0, data, error, 1, 0);
  if (error) begin
    blh_top_log::error($sformatf("APB read of partition %0d %s (%s): PSLVERR", p,
                                 window_word_name(offset), what));
  end
  if (data != expected) begin
    blh_top_log::error($sformatf("APB read of partition %0d %s (%s): %h, expected %h", p,
                                 window_word_name(offset), what, data, expected));
  end
  if (exact_waits && env.apb.last_waits != WINDOW_READ_WAITS) begin
    blh_top_log::error($sformatf("APB read of partition %0d %s (%s): %0d wait states, expected %0d",
                                 p, window_word_name(offset), what, env.apb.last_waits,
                                 WINDOW_READ_WAITS));
  end
endtask

task window_tap_check(int unsigned p, int unsigned offset, bit [31:0] expected, string what,
                      bit pins = 0);
  bit [31:0] data;
  bit error;
  bit core_in_reset;
  if (pins) pin_regacc(2'd1, blh_top_regs::window(p, offset), 0, data, error, core_in_reset);
  else env.tap.regacc(2'd1, blh_top_regs::window(p, offset), 0, data, error, core_in_reset);
  if (error || core_in_reset) begin
    blh_top_log::error($sformatf("TAP read of partition %0d %s (%s): error %0b core in reset %0b",
                                 p, window_word_name(offset), what, error, core_in_reset));
  end
  if (data != expected) begin
    blh_top_log::error($sformatf("TAP read of partition %0d %s (%s): %h, expected %h", p,
                                 window_word_name(offset), what, data, expected));
  end
endtask

// Read every window word of every partition and compare with window_expect.
// A TAP read takes about 1,400 cycles, so over the TAP the large build reads
// every word of one partition and, when asked, CHAIN_MASK[0] of the others.
task window_check_all(string what, bit over_tap, bit tap_every_partition = 0);
  int unsigned errors_before = blh_top_log::errors;
  int unsigned reads = 0;
  for (int unsigned p = 0; p < PARTS; p++) begin
    foreach (window_words[i]) begin
      int unsigned offset = window_words[i];
      if (over_tap && !FULL_SIZE && p != GENERIC_PART &&
          (!tap_every_partition || offset != WINDOW_CHAIN_MASK))
        continue;
      if (over_tap) window_tap_check(p, offset, window_expect[p][offset], what);
      else window_apb_check(p, offset, window_expect[p][offset], what);
      reads++;
    end
  end
  blh_top_log::info($sformatf("%0d window words read over %s %s: %0d errors", reads,
                              over_tap ? "TAP" : "APB", what, blh_top_log::errors - errors_before));
endtask

// Write a random value to every window word of every partition
task window_fill_random();
  for (int unsigned p = 0; p < PARTS; p++) begin
    foreach (window_words[i]) begin
      int unsigned offset = window_words[i];
      window_expect[p][offset] = window_random_value(offset);
      env.apb.write(blh_top_regs::window(p, offset), window_expect[p][offset]);
    end
  end
endtask

// Take the fault report of a partition and compare its code
task window_take_report(int unsigned p, int unsigned code, string what);
  blh_top_report_t report;
  bit seen;
  env.wait_report(p, 4000, report, seen);
  if (!seen) blh_top_log::error($sformatf("partition %0d: no fault report %s", p, what));
  else blh_top_log::check($sformatf("partition %0d fault code %s", p, what), report.code, code);
endtask

// Run with the reset window: the table and EXPECTED_CRC are the only writes.
// A first request with EXPECTED_CRC still at its reset value of 0 must end
// with CRC, then the run must match the model of the reset configuration.
task window_reset_run(int unsigned p, string what);
  blh_top_run run = new(p);
  blh_top_done_t done;
  bit seen;
  run.cfg = window_reset_config();
  run.random_table(1, 3, 3, 0);
  run.compute();
  foreach (run.entries[k]) env.write_entry(p, k, run.entries[k]);
  if (run.expected_crc != 0) begin
    env.sm.request(p);
    env.wait_done(p, 4000, done, seen);
    if (seen) begin
      blh_top_log::check($sformatf("result with EXPECTED_CRC at its reset value after %s", what),
                         done.result, MODEL_CRC);
    end
    window_take_report(p, MODEL_CRC, {"of the CRC end after ", what});
  end
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  window_expect[p][blh_top_regs::EXPECTED_CRC] = run.expected_crc;
  blh_top_log::info($sformatf("partition %0d: run with the reset window after %s", p, what));
  env.run_and_check(run, 40000);
endtask

// Pend a software request under UPDATE_MASK, then clear the mask at this
// falling edge; return the completion cycle of the clearing write
task window_release_request(int unsigned p, output longint unsigned cleared_at);
  bit [31:0] unused;
  bit error;
  env.apb.write(blh_top_regs::UPDATE_MASK, 32'h1 << p);
  env.apb.write(blh_top_regs::CMD_START, 32'h1 << p);
  @(negedge env.part_vif.clk);
  window_transfer_now(1, blh_top_regs::UPDATE_MASK, 0, 4'hF, unused, error, cleared_at);
  if (error) blh_top_log::error("UPDATE_MASK write refused");
endtask

// Wait at falling edges until the given cycle
task window_wait_until(longint unsigned at);
  while (env.cycle() < at) env.wait_cycles(1);
  if (env.cycle() != at) begin
    blh_top_log::error($sformatf("cycle %0d already passed, now %0d", at, env.cycle()));
  end
endtask

// Cycles from the completion of the write that releases a request to the
// first window read that the snapshot holds. The run has a wrong
// EXPECTED_CRC, so each snapshot ends with CRC and touches nothing.
task window_snapshot_start(blh_top_run run, output int unsigned start);
  int unsigned p = run.partition;
  bit found = 0;
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), ~run.expected_crc);
  for (int unsigned offset = 1; offset < 40 && !found; offset++) begin
    longint unsigned cleared_at;
    longint unsigned read_at;
    bit [31:0] word;
    bit error;
    blh_top_done_t done;
    bit seen;
    window_release_request(p, cleared_at);
    window_wait_until(cleared_at + offset);
    window_transfer_now(0, blh_top_regs::window(p, blh_top_regs::RUN_CTRL), 0, 0, word, error,
                        read_at);
    if (env.apb.last_waits > WINDOW_READ_WAITS) begin
      found = 1;
      start = offset;
      blh_top_log::info($sformatf(
                        "partition %0d: a window read set up %0d cycles after the releasing write is held %0d cycles",
                        p, offset, env.apb.last_waits));
    end
    env.wait_done(p, 4000, done, seen);
    if (seen) blh_top_log::check("result of a snapshot with a wrong EXPECTED_CRC", done.result,
                                 MODEL_CRC);
    window_take_report(p, MODEL_CRC, "of a calibration snapshot");
  end
  if (!found) begin
    blh_top_log::error("no window read was held by the snapshot");
    start = 8;
  end
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
endtask

// A partial write to another partition's window, set up at the calibrated
// start of a snapshot that ends with CRC
task window_longest_write(blh_top_run run, int unsigned start, int unsigned other);
  int unsigned p = run.partition;
  longint unsigned cleared_at;
  longint unsigned done_at;
  bit [31:0] unused;
  bit error;
  blh_top_done_t done;
  bit seen;
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), ~run.expected_crc);
  window_release_request(p, cleared_at);
  window_wait_until(cleared_at + start);
  window_transfer_now(1, blh_top_regs::window(other, WINDOW_CHAIN_MASK), $urandom, 4'h3, unused,
                      error, done_at);
  blh_top_log::info($sformatf("partial write at the start of a snapshot held %0d wait states",
                              env.apb.last_waits));
  blh_top_log::check("PSLVERR of a partial write held by a snapshot", error, 0);
  env.wait_done(p, 4000, done, seen);
  if (seen) blh_top_log::check("result of a snapshot with a wrong EXPECTED_CRC", done.result,
                               MODEL_CRC);
  window_take_report(p, MODEL_CRC, "of the snapshot that held a write");
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
endtask

// A small BIST run with weights, masks and random controls
function blh_top_run window_run(int unsigned p, int unsigned intervals, int unsigned patterns,
                                int unsigned length);
  blh_top_run run = generic_run(p, intervals, patterns, patterns, length, 0);
  run.cfg.chain_mask = blh_run_model::random_mask(10);
  run.random_weights();
  foreach (run.entries[k]) run.entries[k].weight_en = 1'b1;
  return run;
endfunction

// The same table under another configuration, with its own model
function blh_top_run window_rerun(blh_top_run run, blh_run_config cfg);
  blh_top_run other = new(run.partition);
  blh_generic_part_model part = new();
  other.cfg = cfg;
  foreach (run.entries[k]) other.entries.push_back(run.entries[k].copy());
  other.model = new(cfg, other.entries, part, run.partition);
  other.model.run_bist();
  other.expected_crc = run.expected_crc;
  return other;
endfunction

// Set one window word of a configuration from its register value
function void window_set_word(blh_run_config cfg, int unsigned offset, bit [31:0] word);
  if (offset >= WINDOW_WEIGHT) begin
    for (int unsigned i = 0; i < 8; i++) cfg.weight[8*((offset-WINDOW_WEIGHT)/4)+i] = word[4*i+:4];
  end else if (offset >= WINDOW_CHAIN_MASK) begin
    cfg.chain_mask[32*((offset-WINDOW_CHAIN_MASK)/4)+:32] = word;
  end else begin
    blh_top_log::error($sformatf("window_set_word does not handle offset %h", offset));
  end
endfunction

// Take the pins, reset the TAP over trst_n and place it in Run-Test/Idle
task window_pins_start();
  pins_take();
  pin_trst(1'b0);
  #100ns;
  env.tap.vif.remote_tms = 1'b1;
  #10ns;
  pin_trst(1'b1);
  pin_idle_from_reset();
endtask

// One TAP access and one APB write. The APB write is set up so that, with
// one wait state, it would complete offset cycles after the TAP access
// lands. Return the APB completion cycle relative to that landing.
task window_meet_trial(int tap_offset, int offset, bit [1:0] tap_op, bit [15:0] tap_addr,
                       bit [31:0] tap_value, bit [15:0] apb_addr, bit [31:0] apb_value,
                       bit [3:0] apb_strb, output bit [31:0] tap_rdata, output bit tap_error,
                       output bit apb_error, output int apb_done);
  longint unsigned anchor;
  longint unsigned done_at;
  bit core_in_reset;
  pin_regacc_request(tap_op, tap_addr, tap_value);
  @(negedge env.part_vif.clk);
  anchor = env.cycle();
  fork
    pin_update();
    begin
      bit [31:0] unused;
      if (tap_offset + offset < 2) begin
        blh_top_log::error($sformatf("APB write %0d cycles after the TAP access cannot be set up",
                                     offset));
      end else begin
        env.wait_cycles(tap_offset + offset - 2);
      end
      window_transfer_now(1, apb_addr, apb_value, apb_strb, unused, apb_error, done_at);
    end
  join
  apb_done = int'(longint'(done_at) - longint'(anchor)) - tap_offset;
  pin_regacc_status(tap_rdata, tap_error, core_in_reset);
  if (core_in_reset) blh_top_log::error("TAP status reports core in reset");
endtask

// ---------------------------------------------------------------------------
// APB and TAP on one window word in one cycle
// ---------------------------------------------------------------------------

task access_window_same_cycle();
  int tap_offset;
  int unsigned p = GENERIC_PART;
  int unsigned q = PARTS - 1;
  bit [15:0] addrs[4];
  int unsigned parts[4];
  int unsigned offsets[4];
  bit [3:0] strobes[4];

  program_globals();
  env.apb.strict_waits = 0;
  window_pins_start();

  // Place the TAP write in clk cycles from the ports
  set_irq_done();
  calibrate_tap_write(tap_offset);

  offsets = '{WINDOW_CHAIN_MASK, WINDOW_CHAIN_MASK, blh_top_regs::EXPECTED_CRC, WINDOW_WEIGHT};
  strobes = '{4'hF, 4'h3, 4'hC, 4'h1};
  parts = '{p, p, p, q};
  foreach (addrs[i]) addrs[i] = blh_top_regs::window(parts[i], offsets[i]);
  foreach (addrs[i]) begin
    int unsigned tap_wins = 0;
    int unsigned apb_wins = 0;
    for (int offset = -WINDOW_SWEEP; offset <= WINDOW_SWEEP; offset++) begin
      bit [31:0] base = $urandom;
      bit [31:0] apb_value = $urandom;
      bit [31:0] tap_value = $urandom;
      bit [31:0] tap_last;
      bit [31:0] apb_last;
      bit [31:0] word;
      bit [31:0] unused;
      bit tap_error;
      bit apb_error;
      int apb_done;
      string what = $sformatf("%s strobes %b, APB %0d cycles after TAP", window_word_name(
                              offsets[i]), strobes[i], offset);
      tap_last = tap_value;
      apb_last = window_merge(tap_value, apb_value, strobes[i]);
      while (apb_last == tap_last) begin
        apb_value = ~tap_value;
        apb_last = window_merge(tap_value, apb_value, strobes[i]);
      end
      env.apb.write(addrs[i], base);
      window_meet_trial(tap_offset, offset, 2'd2, addrs[i], tap_value, addrs[i], apb_value,
                        strobes[i], unused, tap_error, apb_error, apb_done);
      blh_top_log::check({what, ": TAP error"}, tap_error, 0);
      blh_top_log::check({what, ": PSLVERR"}, apb_error, 0);
      env.apb.read(addrs[i], word);
      blh_top_log::info($sformatf("%s (APB done at %0d): word %h, TAP alone %h, APB last %h", what,
                                  apb_done, word, tap_last, apb_last));

      // Both writes land; where they meet, APB goes first and TAP second
      if (word == tap_last) tap_wins++;
      else if (word == apb_last) apb_wins++;
      else blh_top_log::error($sformatf("%s: word %h is neither TAP last %h nor APB last %h", what,
                                        word, tap_last, apb_last));
      if (offset <= 0) blh_top_log::check({what, ": word"}, word, tap_last);
      else blh_top_log::check({what, ": word"}, word, apb_last);
      if (offset == 0) window_tap_check(parts[i], offsets[i], tap_last, what, 1);
    end
    blh_top_log::info($sformatf("%s strobes %b: TAP last in %0d trials, APB last in %0d",
                                window_word_name(offsets[i]), strobes[i], tap_wins, apb_wins));
  end

  // A TAP read meeting a read-modify-write sees the merged word
  for (int offset = -WINDOW_SWEEP; offset <= WINDOW_SWEEP; offset++) begin
    bit [31:0] base = $urandom;
    bit [31:0] apb_value = ~base;
    bit [31:0] merged = window_merge(base, apb_value, 4'h9);
    bit [31:0] seen;
    bit tap_error;
    bit apb_error;
    int apb_done;
    string what = $sformatf("TAP read, APB partial write %0d cycles after it", offset);
    env.apb.write(addrs[0], base);
    window_meet_trial(tap_offset, offset, 2'd1, addrs[0], 0, addrs[0], apb_value, 4'h9, seen,
                      tap_error, apb_error, apb_done);
    blh_top_log::info($sformatf("%s (APB done at %0d): TAP read %h, before %h, merged %h", what,
                                apb_done, seen, base, merged));
    blh_top_log::check({what, ": TAP error"}, tap_error, 0);
    blh_top_log::check({what, ": PSLVERR"}, apb_error, 0);
    blh_top_log::check({what, ": TAP read data"}, seen, (offset <= 0) ? merged : base);
    env.apb.read_check(addrs[0], merged, '1, {what, ": word"});
  end
  pins_release();
  env.wait_cycles(20);
  env.sm.dones.delete();
  env.sm.reports.delete();
endtask

// ---------------------------------------------------------------------------
// Lock set by the other master during a read-modify-write
// ---------------------------------------------------------------------------

task access_window_lock_rmw();
  int tap_offset;
  int unsigned p = GENERIC_PART;
  bit [15:0] addr = blh_top_regs::window(p, WINDOW_CHAIN_MASK);
  bit [31:0] word;

  program_globals();
  env.apb.strict_waits = 0;
  window_pins_start();
  set_irq_done();
  calibrate_tap_write(tap_offset);

  // TAP sets the lock across an APB partial write of a chain mask word
  for (int offset = -WINDOW_SWEEP; offset <= WINDOW_SWEEP; offset++) begin
    bit [31:0] base = $urandom;
    bit [31:0] apb_value = ~base;
    bit [3:0] strobe = (offset % 2 == 0) ? 4'h3 : 4'h6;
    bit [31:0] merged = window_merge(base, apb_value, strobe);
    bit [31:0] unused;
    bit tap_error;
    bit apb_error;
    int apb_done;
    bit refused = (offset >= 1);
    string what = $sformatf("APB partial write %0d cycles after the TAP lock", offset);
    env.apb.write(addr, base);
    window_meet_trial(tap_offset, offset, 2'd2, blh_top_regs::LOCK, WINDOW_LOCK_KEY, addr,
                      apb_value, strobe, unused, tap_error, apb_error, apb_done);
    env.apb.read(addr, word);
    blh_top_log::info($sformatf("%s (done at %0d): PSLVERR %0b, word %h, base %h, merged %h", what,
                                apb_done, apb_error, word, base, merged));
    blh_top_log::check({what, ": TAP error of the LOCK write"}, tap_error, 0);
    blh_top_log::check({what, ": PSLVERR"}, apb_error, refused);
    blh_top_log::check({what, ": word"}, word, refused ? base : merged);
    if (apb_error && word != base) blh_top_log::error({what, ": refused write changed the word"});
    env.apb.read_check(blh_top_regs::LOCK, 32'h1, 32'h1, {what, ": LOCK"});

    // The locked TAP cannot write the window
    if (offset == 0) begin
      bit [31:0] unused;
      bit error;
      bit core_in_reset;
      pin_regacc(2'd2, addr, 32'h5A5A_5A5A, unused, error, core_in_reset);
      blh_top_log::check("TAP window write with the lock set: error", error, 1);
      env.apb.read_check(addr, word, '1, "chain mask word after a locked TAP write");
    end
    warm_reset_unlock();
    env.apb.read_check(addr, 0, '1, "chain mask word after rst_n");
  end

  // APB sets the lock across a TAP write of a chain mask word
  for (int offset = -WINDOW_SWEEP; offset <= WINDOW_SWEEP; offset++) begin
    bit [31:0] base = $urandom;
    bit [31:0] tap_value = ~base;
    bit [31:0] unused;
    bit tap_error;
    bit apb_error;
    int apb_done;
    bit refused = (offset <= 0);
    string what = $sformatf("APB lock %0d cycles after a TAP window write", offset);
    env.apb.write(addr, base);
    window_meet_trial(tap_offset, offset, 2'd2, addr, tap_value, blh_top_regs::LOCK,
                      WINDOW_LOCK_KEY, 4'hF, unused, tap_error, apb_error, apb_done);
    env.apb.read(addr, word);
    blh_top_log::info($sformatf("%s (done at %0d): TAP error %0b, word %h", what, apb_done,
                                tap_error, word));
    blh_top_log::check({what, ": PSLVERR of the LOCK write"}, apb_error, 0);
    blh_top_log::check({what, ": TAP error"}, tap_error, refused);
    blh_top_log::check({what, ": word"}, word, refused ? base : tap_value);
    warm_reset_unlock();
  end
  pins_release();
  env.wait_cycles(20);
  env.sm.dones.delete();
  env.sm.reports.delete();
endtask

// ---------------------------------------------------------------------------
// Partial-strobe write meeting the start of a snapshot
// ---------------------------------------------------------------------------

// One trial: the snapshot of run's partition starts and the partial write,
// set up delta cycles from the calibrated first held read, meets it
task window_rmw_trial(blh_top_run run, blh_top_run run_new, int unsigned start, int delta,
                      int unsigned target, int unsigned offset, bit [31:0] old_word,
                      bit [31:0] data, bit [3:0] strobe, ref int unsigned held_count,
                      ref int unsigned free_count);
  int unsigned p = run.partition;
  bit same = (target == p);
  bit [31:0] merged = window_merge(old_word, data, strobe);
  longint unsigned cleared_at;
  longint unsigned done_at;
  bit [31:0] unused;
  bit error;
  bit held;
  blh_top_done_t done;
  bit seen;
  int unsigned result_new = run_new.model.outcome(run_new.expected_crc);
  int unsigned result_old = run.model.outcome(run.expected_crc);
  int unsigned expected;
  blh_top_run used;
  string what = $sformatf("partial write of partition %0d %s set up %0d cycles from the snapshot start",
                          target, window_word_name(offset), delta);

  // Old values everywhere, then release the request and meet its snapshot
  env.program_config(run);
  env.apb.write(blh_top_regs::window(p, blh_top_regs::EXPECTED_CRC), run.expected_crc);
  env.apb.write(blh_top_regs::window(target, offset), old_word);
  env.arm(run_new, 0);
  window_release_request(p, cleared_at);
  window_wait_until(longint'(cleared_at) + longint'(int'(start) + delta));
  window_transfer_now(1, blh_top_regs::window(target, offset), data, strobe, unused, error, done_at);
  held = env.apb.last_waits > WINDOW_PARTIAL_WAITS;
  if (held) held_count++;
  else free_count++;
  blh_top_log::check({what, ": PSLVERR"}, error, 0);

  // A write that the snapshot held lands after the copy, one that went
  // first reaches the run
  used = (same && !held) ? run_new : run;
  expected = (same && !held) ? result_new : result_old;
  env.wait_done(p, 40000, done, seen);
  blh_top_log::info($sformatf("%s: %0d wait states, %s, result %0d (new value gives %0d, old %0d)",
                              what, env.apb.last_waits, held ? "held" : "not held",
                              seen ? done.result : 99, result_new, result_old));
  if (seen) begin
    blh_top_log::check({what, ": result"}, done.result, expected);
    if (done.result == MODEL_PASS || done.result == MODEL_FAIL) begin
      env.wait_released(p);
      env.scoreboard.check_complete(p);
    end
  end
  env.disarm(p);
  if (expected != MODEL_CRC) env.check_outcome(used, expected);
  else window_take_report(p, MODEL_CRC, what);
  env.apb.read_check(blh_top_regs::window(target, offset), merged, '1, {what, ": word read back"});
  env.check_counters();
endtask

task access_window_rmw_snapshot();
  int unsigned a = GENERIC_PART;
  int unsigned b = (GENERIC_PART + 1) % PARTS;
  int unsigned start;
  blh_top_run run;
  blh_top_run run_crc;
  blh_top_run run_mask;
  blh_run_config cfg_mask;
  bit [31:0] mask_word;
  bit [31:0] mask_data;
  bit [3:0] mask_strobe = 4'h2;
  bit [31:0] crc_bad;
  int unsigned held_count;
  int unsigned free_count;

  program_globals(200);
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;

  // A short run of many intervals, so the snapshot copies for a while
  run = window_run(a, 8, 1, 3);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  window_snapshot_start(run, start);

  // The run under a chain mask word whose byte 1 the partial write changes
  mask_word = run.cfg.reg_word(WINDOW_CHAIN_MASK);
  mask_data = mask_word ^ 32'h0000_5A00;
  cfg_mask = run.cfg.copy();
  window_set_word(cfg_mask, WINDOW_CHAIN_MASK, window_merge(mask_word, mask_data, mask_strobe));
  run_mask = window_rerun(run, cfg_mask);
  blh_top_log::info($sformatf("chain mask word %h gives result %0d, %h gives %0d", mask_word,
                              run.model.outcome(run.expected_crc), window_merge(
                              mask_word, mask_data, mask_strobe), run_mask.model.outcome(
                              run_mask.expected_crc)));

  // The run with EXPECTED_CRC wrong in byte 0 until the partial write
  crc_bad = run.expected_crc ^ 32'h0000_00A5;
  run_crc = window_rerun(run, run.cfg.copy());
  run_crc.expected_crc = crc_bad;

  // Same partition: chain mask word, then EXPECTED_CRC
  held_count = 0;
  free_count = 0;
  for (int delta = -4; delta <= 1; delta++) begin
    window_rmw_trial(run, run_mask, start, delta, a, WINDOW_CHAIN_MASK, mask_word, mask_data,
                     mask_strobe, held_count, free_count);
  end
  for (int delta = -4; delta <= 1; delta++) begin
    window_rmw_trial(run_crc, run, start, delta, a, blh_top_regs::EXPECTED_CRC, crc_bad,
                     run.expected_crc, 4'h1, held_count, free_count);
  end
  blh_top_log::info($sformatf("same partition: %0d partial writes held by the snapshot, %0d not",
                              held_count, free_count));
  if (held_count == 0 || free_count == 0) begin
    blh_top_log::error("the sweep did not straddle the start of the snapshot");
  end

  // Another partition's window during the snapshot
  held_count = 0;
  free_count = 0;
  for (int delta = -4; delta <= 1; delta++) begin
    bit [31:0] other = $urandom;
    window_rmw_trial(run, run, start, delta, b, WINDOW_CHAIN_MASK, other, ~other, 4'h9,
                     held_count, free_count);
  end
  blh_top_log::info($sformatf("other partition: %0d partial writes held by the snapshot, %0d not",
                              held_count, free_count));
  if (held_count == 0 || free_count == 0) begin
    blh_top_log::error("writes to another partition's window were not held by the snapshot");
  end

  // Hold a read, then a partial write, for the longest time, at the start of
  // a snapshot of a full table
  run = window_run(a, blh_pkg::MAX_INTERVALS, 1, 3);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  window_snapshot_start(run, start);
  window_longest_write(run, start, b);
  env.sm.ready_percent = 50;
endtask

// ---------------------------------------------------------------------------
// Window writes to a running partition
// ---------------------------------------------------------------------------

task access_window_midrun();
  int unsigned a = GENERIC_PART;
  blh_top_run run;
  blh_top_run next;
  blh_run_config cfg;
  blh_top_done_t done;
  bit seen;
  bit reached;
  bit [31:0] mask_word;
  bit [31:0] mask_data;
  bit [31:0] weight_word;
  bit [31:0] last_mask;
  bit [3:0] mask_strobe = 4'h5;
  int unsigned last_offset = WINDOW_CHAIN_MASK + 4 * (WINDOW_MASK_WORDS - 1);

  program_globals(200);
  env.apb.strict_waits = 0;
  env.tap.reset();
  run = window_run(a, 4, 30, 8);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  env.check_programmed(run);

  // New words for the next run
  mask_word = run.cfg.reg_word(WINDOW_CHAIN_MASK);
  mask_data = ~mask_word;
  weight_word = run.cfg.reg_word(WINDOW_WEIGHT) ^ 32'h1357_9BDF;
  last_mask = run.cfg.reg_word(last_offset) ^ 32'h0100_0080;
  cfg = run.cfg.copy();
  window_set_word(cfg, WINDOW_CHAIN_MASK, window_merge(mask_word, mask_data, mask_strobe));
  window_set_word(cfg, WINDOW_WEIGHT, weight_word);
  window_set_word(cfg, last_offset, last_mask);
  next = window_rerun(run, cfg);

  // Write mid-shift over both ports
  env.arm(run);
  env.sm.request(a);
  wait_phases('{a}, '{PHASE_SHIFT}, 40000, reached);
  fork
    begin
      bit [31:0] unused;
      bit error;
      longint unsigned done_at;
      @(negedge env.part_vif.clk);
      window_transfer_now(1, blh_top_regs::window(a, WINDOW_CHAIN_MASK), mask_data, mask_strobe,
                          unused, error, done_at);
      blh_top_log::check("PSLVERR of the partial write mid-run", error, 0);
      blh_top_log::check("wait states of the partial write mid-run", env.apb.last_waits,
                         WINDOW_PARTIAL_WAITS);
      env.apb.write(blh_top_regs::window(a, last_offset), last_mask);
    end
    env.tap.write(blh_top_regs::window(a, WINDOW_WEIGHT), weight_word);
  join
  blh_top_log::info($sformatf("partition %0d: window written by shift %0d of %0d", a,
                              env.scoreboard.shift_index[a], run.model.shifts.size()));
  if (!env.part_vif.clamp[a] || env.sm.dones.size() != 0) begin
    blh_top_log::error("the run ended before the window writes completed");
  end
  env.apb.read_check(blh_top_regs::window(a, WINDOW_CHAIN_MASK), next.cfg.reg_word(
                     WINDOW_CHAIN_MASK), '1, "chain mask word written mid-run");
  env.apb.read_check(blh_top_regs::window(a, WINDOW_WEIGHT), weight_word, '1,
                     "weight word written mid-run");
  window_tap_check(a, last_offset, last_mask, "last chain mask word written mid-run");

  // The run ends on the configuration it snapshotted
  finish_run(run, 400000);
  env.check_counters();

  // The next run takes the new words
  blh_top_log::info($sformatf("next run: model result %0d bitmap %h", next.model.outcome(
                              next.expected_crc), next.model.fail_bitmap));
  env.check_programmed(next);
  env.run_and_check(next, 400000);
  env.tap.stop();
endtask

// ---------------------------------------------------------------------------
// Window reset values after por_n
// ---------------------------------------------------------------------------

task access_window_reset_values();
  int unsigned q = PARTS - 1;
  program_globals(200);
  env.apb.strict_waits = 1;

  // Fill every window word and read it back
  window_fill_random();
  window_check_all("before por_n", 0);

  // Power-on reset alone with every partition in service
  env.check_counters();
  env.sm.dones.delete();
  env.sm.reports.delete();
  env.part_vif.por_n = 1'b0;
  blh_top_log::info("por_n asserted");
  env.wait_cycles(20);
  env.part_vif.por_n = 1'b1;
  env.apb.strict_waits = 0;
  apb_first_read(blh_top_regs::window(q, WINDOW_CHAIN_MASK), 0, "por_n", 2, 30);
  env.apb.strict_waits = 1;

  // Every word reads its reset value at once over both ports
  for (int unsigned p = 0; p < PARTS; p++) window_expect_reset(p);
  window_check_all("after por_n", 0);
  env.tap.reset();
  window_check_all("after por_n", 1, 1);
  env.tap.stop();

  // The next run takes the reset values
  program_globals(200);
  window_reset_run(GENERIC_PART, "por_n");
endtask

// ---------------------------------------------------------------------------
// Warm reset during a read-modify-write and during a snapshot
// ---------------------------------------------------------------------------

// Cycles of rst_n low, at least 6 + S, so that a write whose PREADY comes
// while rst_n is still low was carried out before the reset
localparam int unsigned WINDOW_WARM_LOW =
    (6 + blh_pkg::FABRIC_STAGES > 10) ? 6 + blh_pkg::FABRIC_STAGES : 10;

task access_window_warm_reset();
  int unsigned a = GENERIC_PART;
  int unsigned early = 0;
  int unsigned late = 0;
  int unsigned start;
  bit [3:0] strobe = 4'h6;
  int last_before = int'(guard_freeze_edge()) - 2;
  int unsigned min_waits;
  int unsigned max_waits;
  blh_top_run run;

  program_globals(200);
  env.apb.strict_waits = 0;
  env.sm.ready_percent = 100;
  env.tap.reset();
  expect_recover = '0;
  expect_faulted = '0;
  expect_scan_state = '0;

  // Partial write of a chain mask word set up at offsets around rst_n, up to
  // the last offset taken before the freeze and beyond it
  first_read_waits(WINDOW_WARM_LOW, min_waits, max_waits);
  for (int offset = -WINDOW_SWEEP; offset <= last_before + 2 * WINDOW_SWEEP; offset++) begin
    bit [31:0] data = $urandom;
    bit [31:0] rdata;
    bit error;
    longint unsigned done_at;
    bit carried_before;
    int unsigned other = (a + 1 + ((offset + 2) % (PARTS - 1))) % PARTS;
    string what;
    if (offset < 0) what = $sformatf("rst_n %0d cycles after the partial write", -offset);
    else what = $sformatf("rst_n %0d cycles before the partial write", offset);
    done_at = 0;
    window_fill_random();
    @(negedge env.part_vif.clk);
    fork
      begin
        if (offset > 0) env.wait_cycles(offset);
        window_transfer_now(1, blh_top_regs::window(a, WINDOW_CHAIN_MASK), data, strobe, rdata,
                            error, done_at);
      end
      begin
        if (offset < 0) env.wait_cycles(-offset);
        warm_assert();
        env.wait_cycles(WINDOW_WARM_LOW);
        warm_release();

        // Read in the first cycle after the reset when the write has completed
        if (done_at != 0 && done_at < warm_rise) begin
          apb_first_read(blh_top_regs::window(other, 'h04), 32'h11, {what, ", TIMING"}, min_waits,
                         max_waits);
        end
      end
    join
    wait (freeze_watch_done);
    blh_top_log::check({what, ": PSLVERR"}, error, 0);

    // A write completed before the reset is cleared by it, a held one lands
    // once after it on the reset value
    carried_before = done_at < warm_rise;
    if (carried_before) early++;
    else late++;

    // Taken at the end of its first access cycle, edge offset + 2, so before
    // the freeze exactly when that is no later than the freeze edge
    blh_top_log::check({what, ": carried out before the reset"}, carried_before,
                       offset <= last_before);
    for (int unsigned p = 0; p < PARTS; p++) window_expect_reset(p);
    if (!carried_before) begin
      window_expect[a][WINDOW_CHAIN_MASK] = window_merge(0, data, strobe);
    end
    blh_top_log::info($sformatf("%s: write completed %0d cycles after rst_n fell, carried out %s",
                                what, longint'(done_at) - longint'(warm_fall), carried_before ?
                                "before the reset" : "after the reset"));
    done_at = 0;
    window_check_all(what, 0);
    window_tap_check(a, WINDOW_CHAIN_MASK, window_expect[a][WINDOW_CHAIN_MASK], what);
    if (FULL_SIZE) window_tap_check(other, 'h00, 0, what);

    // The next run takes the words as they read
    program_globals(200);
    begin
      blh_top_run reset_run = new(a);
      reset_run.cfg = window_reset_config();
      window_set_word(reset_run.cfg, WINDOW_CHAIN_MASK, window_expect[a][WINDOW_CHAIN_MASK]);
      reset_run.random_table(1, 2, 2, 0);
      reset_run.compute();
      env.program_table(reset_run);
      window_expect[a][blh_top_regs::EXPECTED_CRC] = reset_run.expected_crc;
      env.run_and_check(reset_run, 40000);
    end
  end
  blh_top_log::info($sformatf("partial writes carried out before the reset %0d, after it %0d",
                              early, late));
  if (early == 0 || late == 0) blh_top_log::error("the sweep did not straddle the freeze");

  // Warm reset during the snapshot's window reads
  run = window_run(a, 4, 1, 3);
  run.compute();
  env.program_config(run);
  env.program_table(run);
  window_snapshot_start(run, start);
  for (int delta = (start > 4) ? -4 : 1 - int'(start); delta <= int'(window_words.size());
       delta += FULL_SIZE ? 3 : 5) begin
    longint unsigned cleared_at;
    string what = $sformatf("rst_n %0d cycles from the snapshot's first held read", delta);
    window_fill_random();
    env.program_config(run);
    env.program_table(run);
    set_handshakes(a, 400, 2);
    window_release_request(a, cleared_at);
    window_wait_until(longint'(cleared_at) + longint'(int'(start) + delta));
    warm_assert();
    env.wait_cycles(WINDOW_WARM_LOW);
    warm_release();
    apb_first_read(blh_top_regs::window(a, WINDOW_CHAIN_MASK), 0, {what, ", CHAIN_MASK[0]"},
                   min_waits, max_waits);
    wait (freeze_watch_done);
    env.wait_cycles(600);
    check_no_done(a, {"after ", what});
    if (env.part_vif.quiesce_req[a] || env.part_vif.clamp[a]) begin
      blh_top_log::error({"partition left mission mode after ", what});
    end
    env.apb.read_check(blh_top_regs::PENDING, 0, '1, {"PENDING after ", what});
    env.apb.read_check(blh_top_regs::RUNNING, 0, '1, {"RUNNING after ", what});
    for (int unsigned p = 0; p < PARTS; p++) window_expect_reset(p);
    window_check_all(what, 0);
    if (FULL_SIZE) begin
      window_tap_check(a, 'h00, 0, what);
      window_tap_check(a, WINDOW_CHAIN_MASK, 0, what);
    end
    set_handshakes(a);
    program_globals(200);
    window_reset_run(a, what);
  end

  // Every word over the TAP once more
  window_check_all("after the warm resets", 1);
  env.tap.stop();
  env.sm.ready_percent = 50;
endtask
