// Reference model self-test

module blh_model_tb;
  import blh_model_pkg::*;

  localparam int unsigned CHAINS = blh_build_pkg::NUM_CHAINS;
  localparam int unsigned LANES = blh_build_pkg::NUM_CHANNELS;
  localparam int unsigned DOMAINS = blh_build_pkg::NUM_DOMAINS;

  int unsigned checks;
  int unsigned errors;

  // Count a check and report a failure
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  // Phase shifter bit of one chain, computed bit by bit
  function automatic bit phase_bit(bit [63:0] hold, int unsigned chain);
    int unsigned block = chain / 64;
    return hold[chain%64] ^ hold[(chain+21+2*block)%64] ^ hold[(chain+43+5*block)%64];
  endfunction

  // Weighted bit of one chain, computed bit by bit
  function automatic bit weighted_bit(bit [63:0] hold, bit [3:0] code, int unsigned chain);
    bit first = phase_bit(hold, chain);
    bit second = phase_bit(hold, (chain + 1) % CHAINS);
    bit third = phase_bit(hold, (chain + 2) % CHAINS);
    case (code)
      1: return first & second;
      2: return first | second;
      3: return first & second & third;
      4: return first | second | third;
      default: return first;
    endcase
  endfunction

  // x^n modulo x^64 + x^4 + x^3 + x + 1
  function automatic bit [63:0] x_power(int unsigned n);
    bit [63:0] value = 64'h1;
    for (int unsigned i = 0; i < n; i++) begin
      value = {value[62:0], 1'b0} ^ (value[63] ? 64'h1B : 64'h0);
    end
    return value;
  endfunction

  function automatic blh_chain_bits_t one_chain(int unsigned chain);
    blh_chain_bits_t bits = '0;
    bits[chain] = 1'b1;
    return bits;
  endfunction

  // Table of one interval per pattern count
  function automatic void make_table(ref blh_interval_entry entries[$], input int unsigned count,
                                     input int unsigned patterns);
    entries.delete();
    for (int unsigned k = 0; k < count; k++) begin
      blh_interval_entry entry = new({$urandom, $urandom}, 0, patterns, 8'(k * 37));
      entries.push_back(entry);
    end
  endfunction

  task automatic test_crc();
    bit [7:0] text[$];
    blh_interval_entry entries[$];
    blh_crc32c_model crc = new();
    bit [31:0] direct;
    $display("CRC-32C");
    for (int unsigned i = 0; i < 9; i++) text.push_back(8'("1" + i));
    check(blh_crc32c_model::of_bytes(text) == 32'hE306_9283, "CRC-32C of 123456789");
    text.delete();
    check(blh_crc32c_model::of_bytes(text) == 32'h0, "CRC-32C of nothing");

    // Table bytes go seed low, seed high, golden low, golden high, control
    begin
      blh_interval_entry entry = new(
          64'h0807_0605_0403_0201, 64'h100F_0E0D_0C0B_0A09, 4096, 8'hA5, 1, 4'hF
      );
      entries.push_back(entry);
    end
    text.delete();
    for (int unsigned b = 1; b <= 16; b++) text.push_back(8'(b));
    text.push_back(8'hFF);
    text.push_back(8'h5F);
    text.push_back(8'hFA);
    text.push_back(8'h01);
    check(entries[0].control_word() == 32'h01FA_5FFF, "control word fields");
    direct = blh_crc32c_model::of_bytes(text);
    check(blh_crc32c_model::of_table(entries, 1) == direct, "table CRC byte order");
    crc.start();
    foreach (text[i]) crc.add_byte(text[i]);
    check(crc.result() == direct, "CRC restart");
  endtask

  task automatic test_ring();
    bit [63:0] state;
    bit [63:0] start;
    bit seen[bit [63:0]];
    bit repeated = 0;
    $display("Ring generator");
    check(blh_prpg_model::ring_next(64'h1) == 64'h2, "ring step of bit 0");
    check(blh_prpg_model::ring_next(64'h8000_0000_0000_0000) == 64'h1, "ring step of bit 63");
    check(blh_prpg_model::ring_next(64'h8) == 64'h210, "ring step through tap 3 to 9");
    check(blh_prpg_model::ring_next(64'h2000) == 64'h2400_4000, "ring step through taps 13");
    check(blh_prpg_model::ring_next(64'h2_0000_0000_0000) == 64'h0084_0000_0000_0000,
          "ring step through tap 49 to 55");

    // No state repeats within 100000 steps
    start = 64'h1;
    state = start;
    for (int unsigned i = 0; i < 100000; i++) begin
      if (seen.exists(state) || state == 0) repeated = 1;
      seen[state] = 1;
      state = blh_prpg_model::ring_next(state);
    end
    check(!repeated, "ring generator repeats within 100000 steps");
  endtask

  task automatic test_prpg();
    blh_prpg_model prpg = new();
    blh_chain_bits_t bits;
    blh_chain_bits_t expected;
    bit [3:0] codes[CHAINS/8];
    bit mismatch;
    $display("PRPG");

    // Single ring bit through the phase shifter
    prpg.reseed(64'h4000_0000_0000_0000, 0, 0);
    bits = prpg.step_bist();
    expected = '0;
    expected[20] = 1;
    expected[42] = 1;
    expected[63] = 1;
    if (CHAINS > 64) begin
      expected[79]  = 1;
      expected[104] = 1;
      expected[127] = 1;
      expected[138] = 1;
      expected[166] = 1;
      expected[191] = 1;
      expected[197] = 1;
      expected[228] = 1;
      expected[255] = 1;
    end
    check(bits == expected, "phase shifter of ring bit 63");
    check(prpg.steps == 1, "step count");

    // Hold keeps the seed while R[3:0] is below the threshold
    prpg.reseed(64'h4000_0000_0000_0000, 1, 0);
    bits = prpg.step_bist();
    expected = '0;
    expected[19] = 1;
    expected[41] = 1;
    expected[62] = 1;
    check(bits[63:0] == expected[63:0], "hold register keeps the seed");
    check(prpg.hold == 64'h4000_0000_0000_0000 && prpg.ring == 64'h8000_0000_0000_0000,
          "hold and ring after a held step");

    // Threshold behaviour over many steps against R[3:0]
    prpg.reseed(64'h1234_5678_9ABC_DEF0, 9, 0);
    mismatch = 0;
    for (int unsigned i = 0; i < 500; i++) begin
      bit [63:0] hold_before = prpg.hold;
      bit [63:0] next = blh_prpg_model::ring_next(prpg.ring);
      void'(prpg.step_bist());
      if (prpg.hold != (next[3:0] >= 9 ? next : hold_before)) mismatch = 1;
    end
    check(!mismatch, "hold threshold 9 follows R[3:0] >= 9");

    // Weighting against a bit-by-bit evaluation
    foreach (codes[g]) codes[g] = 4'(g % 7);
    prpg.set_weights(codes);
    mismatch = 0;
    for (int unsigned trial = 0; trial < 50; trial++) begin
      prpg.reseed({$urandom, $urandom}, 0, 1);
      bits = prpg.step_bist();
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (bits[c] != weighted_bit(prpg.hold, codes[c/8], c)) mismatch = 1;
      end
    end
    check(!mismatch, "weighted stimulus matches per-chain evaluation");

    // ATE injection of word bit k into ring bit 2k + 1
    prpg.clear();
    bits = prpg.step_ate(1, 8);
    check(prpg.ring == 64'h2, "ATE injection of bit 0");
    prpg.clear();
    void'(prpg.step_ate('1, LANES));
    check(prpg.ring == (LANES == 32 ? 64'hAAAA_AAAA_AAAA_AAAA : 64'hAAAA),
          "ATE injection of every channel");
  endtask

  task automatic test_compactor();
    blh_compactor_model compactor = new();
    bit distinct = 1;
    bit mismatch = 0;
    $display("Compactor");

    // Three lanes per chain, distinct modulo 8
    for (int unsigned c = 0; c < CHAINS; c++) begin
      int unsigned lane[3];
      for (int unsigned k = 0; k < 3; k++) lane[k] = blh_compactor_model::lane(c, k);
      if (lane[0] % 8 == lane[1] % 8 || lane[0] % 8 == lane[2] % 8 || lane[1] % 8 == lane[2] % 8) begin
        distinct = 0;
      end
      for (int unsigned k = 0; k < 3; k++) if (lane[k] >= LANES) distinct = 0;
    end
    check(distinct, "compactor lanes distinct modulo 8");

    // Hand-worked lanes
    if (LANES == 32) begin
      check(compactor.compact(one_chain(0), '0) == 32'h0004_0201, "lanes of chain 0");
      check(compactor.compact(one_chain(13), '0) == 32'h0140_2000, "lanes of chain 13");
      check(compactor.compact(one_chain(168), '0) == 32'h0402_0100, "lanes of chain 168");
      check(compactor.compact(one_chain(20), '0) == 32'h2010_0001, "lanes of chain 20");
    end else begin
      check(compactor.compact(one_chain(0), '0) == 8'h07, "lanes of chain 0");
      check(compactor.compact(one_chain(13), '0) == 8'h61, "lanes of chain 13");
      check(compactor.compact(one_chain(20), '0) == 8'h31, "lanes of chain 20");
    end
    check(compactor.compact(one_chain(5), one_chain(5)) == '0, "masked chain dropped");

    // Random vectors against a per-chain evaluation
    for (int unsigned trial = 0; trial < 100; trial++) begin
      blh_chain_bits_t bits = blh_run_model::random_mask(50);
      blh_chain_bits_t mask = blh_run_model::random_mask(20);
      blh_lane_bits_t  expected = '0;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (bits[c] && !mask[c]) begin
          for (int unsigned k = 0; k < 3; k++) expected[blh_compactor_model::lane(c, k)] ^= 1'b1;
        end
      end
      if (compactor.compact(bits, mask) != expected) mismatch = 1;
    end
    check(!mismatch, "compactor matches per-chain evaluation");

    // Fold to the owned width
    check(blh_compactor_model::fold(LANES'(1) << (LANES - 1), 8) == 8'h80, "fold of the top lane");
    if (LANES == 32) begin
      check(blh_compactor_model::fold(32'h0101_0101, 8) == 0, "fold cancels four lanes");
      check(blh_compactor_model::fold(32'h0001_0001, 16) == 0, "fold to 16 cancels two lanes");
      check(blh_compactor_model::fold(32'h0100_0001, 16) == 16'h0101, "fold to 16 keeps lanes");
    end
  endtask

  task automatic test_misr();
    blh_misr_model misr = new();
    bit mismatch = 0;
    $display("MISR");
    misr.clear();
    for (int unsigned t = 0; t < 9; t++) misr.step(t == 8 ? LANES'(1) : '0);
    check(misr.state == 64'h1, "lane 0 at the last cycle gives 1");
    misr.clear();
    misr.step(LANES'(1));
    misr.step('0);
    check(misr.state == 64'h2, "lane 0 one cycle before the end gives x");
    misr.clear();
    for (int unsigned t = 0; t < 65; t++) misr.step(t == 0 ? LANES'(1) : '0);
    check(misr.state == 64'h1B, "x^64 reduces to the polynomial taps");
    misr.clear();
    misr.step(LANES'(1) << (LANES - 1));
    check(misr.state == 64'h1 << (63 - 64 / LANES + 1), "top lane placement");

    // Signature equals the remainder of sum V_t(x) x^(T-1-t)
    for (int unsigned trial = 0; trial < 20; trial++) begin
      int unsigned count = 1 + $urandom % 200;
      bit [63:0] expected = '0;
      misr.clear();
      for (int unsigned t = 0; t < count; t++) begin
        blh_lane_bits_t lanes;
        for (int unsigned l = 0; l < LANES; l++) lanes[l] = 1'($urandom);
        misr.step(lanes);
        for (int unsigned l = 0; l < LANES; l++) begin
          if (lanes[l]) expected ^= x_power(l * (64 / LANES) + count - 1 - t);
        end
      end
      if (misr.state != expected) mismatch = 1;
    end
    check(!mismatch, "MISR signature equals the polynomial remainder");
  endtask

  task automatic test_timing();
    blh_timing_model timing = new(4);
    blh_timing_model mixed = new(2);
    blh_timing_model slow = new(1);
    int unsigned cycles[$];
    $display("Timing");
    for (int unsigned d = 0; d < 4; d++) begin
      timing.pulses[d]  = 2;
      timing.stagger[d] = d;
      timing.ratio[d]   = 1;
    end
    timing.divider   = 2;
    timing.dead_pre  = 1;
    timing.dead_post = 1;
    check(timing.overhead() == 6, $sformatf(
          "four 1:1 domains overhead %0d, expected 6", timing.overhead()));
    timing.pulse_cycles(3, cycles);
    check(cycles.size() == 2 && cycles[0] == 5 && cycles[1] == 6, "domain 3 pulses in 5 and 6");

    // One 1:1 and one 1:2 domain
    mixed.divider   = 2;
    mixed.ratio[1]  = 2;
    mixed.pulses[0] = 2;
    mixed.pulses[1] = 2;
    mixed.pulses[1] = 2;
    check(mixed.overhead() == 6, $sformatf("1:1 and 1:2 overhead %0d, expected 6", mixed.overhead()
          ));
    mixed.pulse_cycles(1, cycles);
    check(cycles.size() == 2 && cycles[0] == 4 && cycles[1] == 6, "1:2 pulses on its edges");

    // One 1:4 domain at divider 4
    slow.divider   = 4;
    slow.ratio[0]  = 4;
    slow.pulses[0] = 2;
    check(slow.overhead() == 8, $sformatf("1:4 overhead %0d, expected 8", slow.overhead()));

    // No capture pulse and no dead time
    slow.ratio[0]  = 1;
    slow.pulses[0] = 0;
    slow.dead_pre  = 0;
    slow.dead_post = 0;
    slow.divider   = 1;
    check(slow.overhead() == 0, "no capture at divider 1");
  endtask

  task automatic test_generic_part();
    blh_generic_part_model part = new();
    blh_scan_state state = new(2);
    int unsigned pulses[DOMAINS];
    blh_capture_ctx_t ctx;
    $display("Generic partition");
    foreach (state.value[j]) begin
      state.value[j]   = '0;
      state.unknown[j] = '0;
    end
    state.value[0][0] = 1'b1;
    foreach (pulses[d]) pulses[d] = 0;
    pulses[0] = 1;
    ctx = '{rerun: 0, window: 0, interval: 0, pattern: 0};
    part.capture(state, 8'h00, pulses, ctx);
    check(state.value[0] == (one_chain(0) | one_chain(CHAINS - DOMAINS
          )) && state.value[1] == one_chain(0), "one pulse spreads bit (0, 0)");

    // Other domains see no change, test points invert their chains
    foreach (state.value[j]) state.value[j] = '0;
    pulses[0] = 0;
    pulses[1] = 1;
    part.capture(state, 8'h01, pulses, ctx);
    check(state.value[0] == '0 && state.value[1] == '0, "tp_en bit 0 has no chain in domain 1");
    part.capture(state, 8'h02, pulses, ctx);
    check(state.value[0][1] && state.value[1][1] && !state.value[0][0],
          "tp_en bit 1 inverts chain 1");

    // X source and defect
    part.add_x_source(DOMAINS);
    part.set_defect(1, 1, 3);
    foreach (state.value[j]) state.value[j] = '0;
    ctx.window = 3;
    part.capture(state, 8'h00, pulses, ctx);
    check(state.unknown[0] == '0 && state.value[1] == one_chain(1), "defect in window 3");
    pulses[0]  = 1;
    ctx.window = 4;
    part.capture(state, 8'h00, pulses, ctx);
    check(state.unknown[0][DOMAINS] && !state.unknown[1][DOMAINS], "X source at position 0");
  endtask

  // Run with one visible chain and no capture, so the signature is the lanes
  task automatic test_run_hand();
    blh_run_config cfg = new();
    blh_generic_part_model part = new();
    blh_interval_entry entries[$];
    blh_run_model run;
    bit [63:0] expected;
    $display("Run, hand-worked");
    cfg.chain_length = 1;
    foreach (cfg.pulses[d]) cfg.pulses[d] = 0;
    cfg.chain_mask = ~one_chain(20);
    begin
      blh_interval_entry entry = new(64'h4000_0000_0000_0000, 0, 1);
      entries.push_back(entry);
    end
    expected = LANES == 32 ? (64'h1 << 40 | 64'h1 << 58 | 64'h1) : (64'h1 << 32 | 64'h1 << 40 | 64'h1);
    entries[0].golden = expected;
    run = new(cfg, entries, part, 2);
    run.run_bist();
    check(run.signature[0] == expected && run.signature_unknown[0] == 0, $sformatf(
          "signature %h, expected %h", run.signature[0], expected));
    check(run.result == MODEL_PASS && run.fail_bitmap == 0 && run.records.size() == 0,
          "golden match passes");
    check(
        run.shifts.size() == 2 && run.shifts[0].scan_in[20] && run.shifts[1].pass == PASS_FLUSH &&
              run.shifts[1].scan_in == 0,
        "shift list of one load and the flush");
    entries[0].golden = expected ^ 64'h10;
    run.entries = entries;
    run.run_bist();
    check(
        run.result == MODEL_FAIL && run.fail_bitmap == 1 && run.records.size() == 1 &&
              run.records[0].actual == expected && run.records[0].expected == (expected ^ 64'h10) &&
              run.records[0].partition == 2,
        "golden mismatch gives FAIL and one record");
    check(run.outcome(run.table_crc()) == MODEL_FAIL && run.outcome(~run.table_crc()) == MODEL_CRC,
          "CRC outcome");
    cfg.ratio_code[0] = 3;
    check(run.outcome(run.table_crc()) == MODEL_CONFIG, "ratio code 3 is a configuration error");
    cfg.ratio_code[0] = 2;
    cfg.divider = 2;
    check(run.outcome(run.table_crc()) == MODEL_CONFIG, "divider 2 with a 1:4 domain");
    cfg.divider = 8;
    check(run.outcome(run.table_crc()) == MODEL_FAIL, "divider 8 with a 1:4 domain");
  endtask

  // Two intervals of one pattern each, with a defect seen by one pattern
  task automatic test_run_defect();
    blh_run_config cfg = new();
    blh_generic_part_model part = new();
    blh_interval_entry entries[$];
    blh_run_model run;
    blh_model_record_t good_records[$];
    int rerun_window;
    $display("Run, defect and diagnosis");
    cfg.chain_length = 6;
    cfg.intervals = 2;
    cfg.diag_en = 1;
    make_table(entries, 2, 1);
    run = new(cfg, entries, part);

    // Golden signatures from the fault-free partition
    run.run_bist();
    for (int unsigned k = 0; k < 2; k++) entries[k].golden = run.signature[k];
    run.entries = entries;
    run.run_bist();
    check(run.result == MODEL_PASS && run.records.size() == 0, "fault-free run passes");

    // Defect in the last pattern of interval 0, also in its rerun
    part.set_defect(3, 2, 0);
    run.run_bist();
    rerun_window = run.rerun_window_of(0);
    check(rerun_window == 0, "rerun window of window 0");
    part.set_defect(3, 2, 0, rerun_window);
    run.run_bist();
    check(run.fail_bitmap == 2'b01 && run.result == MODEL_FAIL, "defect fails interval 0 only");
    check(
        run.records.size() == 2 && run.records[0].kind == 0 && run.records[0].interval == 0 &&
              run.records[1].kind == 1 && run.records[1].interval == 0 &&
              run.records[1].pattern == 0 && run.records[1].actual == run.signature[0],
        "interval record, then the pattern record of pattern 0");
    check(run.rerun_intervals.size() == 1 && run.shifts.size() == 5 * 6, "rerun shifts");

    // Defect only in the run's last pattern fails the last interval
    part.set_defect(3, 2, 1);
    run.run_bist();
    check(run.fail_bitmap == 2'b10 && run.lowest_fail() == 1, "last pattern fails last interval");

    // Several patterns, first-only diagnosis
    cfg.intervals = 3;
    make_table(entries, 3, 5);
    run.entries = entries;
    part.defect_enable = 0;
    run.run_bist();
    for (int unsigned k = 0; k < 3; k++) entries[k].golden = run.signature[k];
    run.run_bist();
    good_records = run.records;
    check(run.result == MODEL_PASS, "five-pattern intervals pass");
    part.set_defect(0, 5, run.window_of(1, 4));
    cfg.diag_first_only = 0;
    run.run_bist();
    check(
        run.fail_bitmap == 3'b010 && run.rerun_intervals.size() == 1 && run.records.size() == 1 + 5,
        "defect in interval 1 pattern 4");
    check(run.rerun_window_of(run.window_of(1, 4)) == 4, "rerun window of interval 1 pattern 4");
  endtask

  // Unmasked X source makes its interval fail, masked it passes
  task automatic test_run_x();
    blh_run_config cfg = new();
    blh_generic_part_model part = new();
    blh_interval_entry entries[$];
    blh_run_model run;
    $display("Run, X source");
    cfg.chain_length = 4;
    make_table(entries, 1, 3);
    run = new(cfg, entries, part);
    run.run_bist();
    entries[0].golden = run.signature[0];
    part.add_x_source(7);
    run.run_bist();
    check(
        run.fail_bitmap == 1 && run.signature_unknown[0] != 0 && run.records[0].actual_unknown != 0,
        "unmasked X fails its interval");
    cfg.chain_mask = one_chain(7);
    run.run_bist();
    entries[0].golden = run.signature[0];
    run.run_bist();
    check(run.fail_bitmap == 0 && run.signature_unknown[0] == 0, "masked X passes");
  endtask

  // ATE run with a hand-worked flush word and the stream layout
  task automatic test_run_ate();
    blh_run_config cfg = new();
    blh_generic_part_model part = new();
    blh_interval_entry entries[$];
    blh_ate_pattern patterns[$];
    blh_ate_word_t stream[$];
    blh_run_model run;
    int unsigned words_per_unload;
    $display("Run, ATE");
    cfg.ate_mode = 1;
    cfg.chain_length = 1;
    foreach (cfg.pulses[d]) cfg.pulses[d] = 0;
    make_table(entries, 1, 1);
    run = new(cfg, entries, part);
    begin
      blh_ate_pattern pattern = new();
      pattern.shift_words.push_back(1);
      patterns.push_back(pattern);
    end
    run.run_ate(patterns, ~one_chain(1));
    check(run.ate_out.size() == 1 && run.ate_out[0].word == 8'h0E && run.ate_out[0].unknown == 0,
          $sformatf("flush word %h, expected 0E", run.ate_out[0].word));
    check(run.shifts[0].scan_in[1] && run.shifts[0].scan_in[22] && run.shifts[0].scan_in[44],
          "ATE stimulus of channel 0");

    // Stream layout with init cycles and masks
    cfg.chain_length = 5;
    cfg.ate_init_cycles = 3;
    cfg.intervals = 2;
    make_table(entries, 2, 2);
    run.entries = entries;
    run.random_ate_patterns(patterns, 30);
    run.ate_stream(patterns, '0, stream);
    words_per_unload = CHAINS / 8;
    check(stream.size() == 4 * (3 + 5) + 4 * words_per_unload, "stream length");
    check(
        stream[0] == patterns[0].init_words[0] && stream[3] == patterns[0].shift_words[0] &&
              stream[8][0] == patterns[1].unload_mask[0],
        "stream order");
    run.run_ate(patterns, '1);
    check(
        run.ate_out.size() == 4 * 5 && run.ate_out[0].pattern == 0 && run.ate_out[19].pattern == 3,
        "one output word per unload shift");
    check(run.ate_out[15].word == 0 && run.ate_out[19].word == 0, "fully masked final unload");
    check(run.result == MODEL_PASS, "ATE run passes");
  endtask

  task automatic test_scheduler();
    blh_sched_model sched;
    int unsigned cost[] = new[4];
    int unsigned prio[] = new[4];
    string error;
    $display("Scheduler");
    foreach (cost[p]) begin
      cost[p] = 4;
      prio[p] = p % 4;
    end

    // Admission order by class, then priority
    sched = new(4, 2);
    sched.configure(10, cost, prio, 0, 1000);
    sched.request(0, 2);
    sched.request(1, 1);
    repeat (3) sched.tick();
    check(sched.copy().on_admit(0) != "", "timer request admitted ahead of software");
    check(sched.on_admit(1) == "", "software request admitted first");
    check(sched.on_admit(0) == "", "timer request admitted second");
    check(sched.copy().on_admit(2) != "", "admission without a request");
    check(sched.check_invariants() == "", "invariants after admission");

    // Requests not yet seen may be passed over
    sched.request(3, 0);
    sched.request(2, 1);
    check(sched.on_end(1, 0, 1) == "", "run end");
    sched.tick();
    error = sched.on_admit(2);
    check(error == "", {"request seen before a later class 0 request: ", error});
    repeat (3) sched.tick();
    check(sched.copy().on_admit(3) != "", "partition 3 does not fit");

    // Budget decrease holds the lowest priority run
    sched.budget_write(5);
    repeat (3) sched.tick();
    check(sched.copy().on_hold(2) != "", "holding a higher priority run first");
    check(sched.on_hold(0) == "", "hold the timer run");
    check(sched.copy().on_hold(2) != "", "no second hold once the rest fits");
    check(sched.copy().on_admit(3) != "", "no admission while a decrease is pending");
    check(sched.on_stopped(0) == "", "held run stops");
    repeat (3) sched.tick();
    check(sched.check_counted(4, 5) == "", "counted after the stop");
    check(sched.copy().on_admit(3) != "", "class 0 request does not fit");
    check(sched.on_end(2, 1, 1) == "", "software run fails");
    check(sched.copy().on_admit(2) != "", "no admission before the fault report is taken");
    check(sched.on_admit(3) == "", "class 0 admitted ahead of the held timer run");
    check(sched.copy().on_resume(0) != "", "resume that does not fit");
    check(sched.copy().on_end(0, 3, 1) != "", "BUDGET end before the hold limit");
    check(sched.copy().on_end(3, 2, 1) != "", "ABORTED end without an abort");
    sched.abort(3);
    repeat (3) sched.tick();
    check(sched.on_end(3, 2, 1) == "", "ABORTED end after an abort");
    check(sched.on_resume(0) == "", "held timer run resumes");
    check(sched.check_counted(4, 5) == "", "counted register");
    sched.budget_write(2);
    repeat (3) sched.tick();
    check(sched.on_hold(0) == "", "hold the run above the budget");
    check(sched.on_end(0, 3, 1) == "", "held run above the budget ends with BUDGET");
    check(sched.check_invariants() == "", "invariants after the BUDGET end");
    check(sched.check_counted(6, 5) != "", "counted above enforced");
    check(sched.check_invariants() == "", "invariants at the end");
  endtask


  // Simple scheduler that acts on its inputs a fixed number of cycles late
  class sched_stub;
    int unsigned parts;
    int unsigned delay;
    longint unsigned budget = 16;
    longint unsigned enforced = 16;
    int unsigned cost[];
    int unsigned prio[];
    bit pending[];
    int unsigned pending_class[];
    bit running[];
    bit held[];
    bit stopped[];
    int unsigned run_cost[];
    int unsigned run_class[];
    int unsigned run_left[];
    bit abort_due[];
    bit report_pending[];
    // Deliberate fault: 1 inverts the priority order, 2 ignores the budget,
    // 3 never admits
    int unsigned mutation;
    // Inputs on their way by the cycle the stub sees them, in port order
    // within each stream
    typedef struct {
      int unsigned kind;
      int unsigned partition;
      longint unsigned value;
    } stub_input_t;
    stub_input_t pipe[longint unsigned][$];
    longint unsigned stream_ready[];
    longint unsigned now;

    function new(int unsigned parts, int unsigned delay);
      this.parts = parts;
      this.delay = delay;
      cost = new[parts];
      prio = new[parts];
      pending = new[parts];
      pending_class = new[parts];
      running = new[parts];
      held = new[parts];
      stopped = new[parts];
      run_cost = new[parts];
      run_class = new[parts];
      run_left = new[parts];
      abort_due = new[parts];
      report_pending = new[parts];
      stream_ready = new[parts + 1];
    endfunction

    // Send an input of kind 0 request, 1 abort or 2 budget write; the stub
    // sees it 0 to delay - 1 cycles later, in port order per partition
    function void send(int unsigned kind, int unsigned partition, longint unsigned value);
      stub_input_t item = '{kind: kind, partition: partition, value: value};
      int unsigned stream = kind == 2 ? parts : partition;
      longint unsigned seen = now + $urandom % delay;
      if (seen < stream_ready[stream]) seen = stream_ready[stream];
      stream_ready[stream] = seen;
      pipe[seen].push_back(item);
    endfunction

    function int unsigned rank_pending(int unsigned p);
      return 4 * pending_class[p] + 3 - prio[p];
    endfunction

    function int unsigned rank_run(int unsigned p);
      return 4 * run_class[p] + 3 - prio[p];
    endfunction

    function longint unsigned counted();
      counted = 0;
      for (int unsigned p = 0; p < parts; p++) begin
        if (running[p] && !(held[p] && stopped[p])) counted += run_cost[p];
      end
    endfunction

    function longint unsigned unheld();
      unheld = 0;
      for (int unsigned p = 0; p < parts; p++) if (running[p] && !held[p]) unheld += run_cost[p];
    endfunction

    // Count and print a model error; under a mutation print the first few as catches
    int unsigned caught;
    function void note(string error, ref int unsigned errors);
      if (error == "") return;
      errors++;
      if (mutation == 0) $display("ERROR: %s", error);
      else if (caught++ < 2) $display("  caught: %s", error);
    endfunction

    // One cycle: see the oldest inputs, then act, reporting to the model
    function void step(blh_sched_model model, ref int unsigned errors, ref int unsigned events);
      stub_input_t inputs[$];
      int best;
      if (pipe.exists(now)) begin
        inputs = pipe[now];
        pipe.delete(now);
      end
      now++;

      // Take the inputs in port order
      foreach (inputs[i]) begin
        int unsigned p = inputs[i].partition;
        case (inputs[i].kind)
          0: begin
            if (!pending[p] || inputs[i].value < pending_class[p]) begin
              pending_class[p] = int'(inputs[i].value);
            end
            pending[p] = 1;
          end
          1: begin
            if (running[p]) abort_due[p] = 1;
            else if (pending[p]) begin
              pending[p] = 0;
              note(model.on_end(p, 2, 0), errors);
              events++;
            end
          end
          default: budget = inputs[i].value;
        endcase
      end

      // End runs: aborts, budget, and normal completion
      for (int unsigned p = 0; p < parts; p++) begin
        int unsigned result = 99;
        bit admitted = 1;
        if (running[p] && abort_due[p]) result = 2;
        else if (running[p] && held[p] && run_cost[p] > budget) result = 3;
        else if (running[p] && !held[p] && run_left[p] == 0) result = $urandom % 2;
        else if (!running[p] && pending[p] && cost[p] > budget) begin
          result   = 3;
          admitted = 0;
        end
        if (result != 99) begin
          note(model.on_end(p, result, admitted), errors);
          events++;
          if (admitted) begin
            running[p] = 0;
            held[p] = 0;
            stopped[p] = 0;
            abort_due[p] = 0;
            report_pending[p] = result != 0;
          end else begin
            pending[p] = 0;
          end
        end
        if (running[p] && !held[p] && run_left[p] > 0) run_left[p]--;
      end

      // Slices stop some cycles after a hold
      for (int unsigned p = 0; p < parts; p++) begin
        if (running[p] && held[p] && !stopped[p] && $urandom % 3 == 0) begin
          stopped[p] = 1;
          note(model.on_stopped(p), errors);
        end
      end

      // Hold the lowest priority run while the rest exceed the budget
      if (unheld() > budget) begin
        best = -1;
        for (int unsigned p = 0; p < parts; p++) begin
          if (running[p] && !held[p] && (best < 0 || rank_run(p) > rank_run(best))) best = p;
        end
        held[best] = 1;
        stopped[best] = 0;
        note(model.on_hold(best), errors);
        events++;
      end
      if (budget >= enforced || counted() <= budget) enforced = budget;

      // Resume the best held run, else admit the best pending partition
      if (budget < enforced || mutation == 3) return;
      best = -1;
      for (int unsigned p = 0; p < parts; p++) begin
        if (running[p] && held[p] && (best < 0 || rank_run(p) < rank_run(best))) best = p;
      end
      if (best >= 0) begin
        if ((stopped[best] && counted() + run_cost[best] <= enforced) ||
            (!stopped[best] && unheld() + run_cost[best] <= budget)) begin
          held[best] = 0;
          stopped[best] = 0;
          note(model.on_resume(best), errors);
          events++;
        end
        return;
      end
      // A mutation picks the lowest priority instead, or skips the fit check
      for (int unsigned p = 0; p < parts; p++) begin
        if (pending[p] && !running[p] && !report_pending[p] && cost[p] <= budget) begin
          if (best < 0) best = p;
          else if (mutation != 1 && rank_pending(p) < rank_pending(best)) best = p;
          else if (mutation == 1 && rank_pending(p) > rank_pending(best)) best = p;
        end
      end
      if (best >= 0 && (counted() + cost[best] <= enforced || mutation == 2)) begin
        pending[best]   = 0;
        running[best]   = 1;
        run_cost[best]  = cost[best];
        run_class[best] = pending_class[best];
        run_left[best]  = 5 + $urandom % 40;
        note(model.on_admit(best), errors);
        events++;
      end
    endfunction
  endclass

  // Random traffic through the stub, checked by the model every cycle
  task automatic test_scheduler_random(input int unsigned mutation, input int unsigned cycles,
                                       output int unsigned random_errors);
    int unsigned parts = 6;
    int unsigned delay = 3;
    blh_sched_model model = new(parts, delay);
    sched_stub stub = new(parts, delay);
    int unsigned cost[] = new[parts];
    int unsigned prio[] = new[parts];
    int unsigned events = 0;
    int unsigned most_worlds = 0;
    random_errors = 0;
    stub.mutation = mutation;
    foreach (cost[p]) begin
      cost[p] = 2 + $urandom % 6;
      prio[p] = $urandom % 4;
    end
    stub.cost = cost;
    stub.prio = prio;
    model.configure(16, cost, prio, 0, 64'hFFFF_FFFF);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Drive inputs to both
      for (int unsigned p = 0; p < parts; p++) begin
        bit abort_now = $urandom % 400 == 0;
        if ($urandom % 40 == 0 && !abort_now) begin
          int unsigned request_class = $urandom % 3;
          model.request(p, request_class);
          stub.send(0, p, request_class);
        end
        if (abort_now) begin
          model.abort(p);
          stub.send(1, p, 0);
        end
        if (stub.report_pending[p] && $urandom % 20 == 0) begin
          stub.report_pending[p] = 0;
          model.report_taken(p);
        end
      end
      if ($urandom % 500 == 0) begin
        longint unsigned budget = 4 + $urandom % 16;
        model.budget_write(budget);
        stub.send(2, 0, budget);
      end

      // Act, then advance both
      stub.step(model, random_errors, events);
      stub.note(model.check_invariants(), random_errors);
      model.tick();
      if (model.world_count() > most_worlds) most_worlds = model.world_count();
      stub.note(model.check_progress(), random_errors);

      // Let time pass, so the simulator frees the states the model dropped
      #1;
    end
    $display("  %0d events, %0d errors, at most %0d model states", events, random_errors,
             most_worlds);
    check(events > cycles / 100, "random traffic reaches the scheduler");
  endtask

  // Random traffic must pass, and each deliberate fault must be caught
  task automatic test_scheduler_traffic();
    int unsigned random_errors;
    $display("Scheduler, random traffic");
    test_scheduler_random(0, 20000, random_errors);
    check(random_errors == 0, $sformatf("%0d false errors under random traffic", random_errors));
    $display("Scheduler, random traffic with the priority order inverted");
    test_scheduler_random(1, 5000, random_errors);
    check(random_errors > 0, "inverted priority order not detected");
    $display("Scheduler, random traffic with the budget ignored");
    test_scheduler_random(2, 5000, random_errors);
    check(random_errors > 0, "admission over the budget not detected");
    $display("Scheduler, random traffic without admissions");
    test_scheduler_random(3, 2000, random_errors);
    check(random_errors > 0, "stalled admission not detected");
  endtask

  // Kept run end met by aborts, with the edges of a one-cycle pulse at one
  // reach stage (H' 5) and L of 6: inputs taken from edge 8, the end leaves
  // at edge 15 and shows at edge 21
  task automatic test_kept_end();
    blh_kept_end_model model;
    $display("Kept run end and aborts");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.first_taken_edge() == 8 && model.leave_edge() == 15 && model.kept_edge() == 21,
          "edges of the kept end");
    model.abort(8);
    check(model.ends_due() == 1, "abort with nothing pending has no effect");
    check(model.on_done(21, MODEL_PASS) == "", "kept end with the run's own result");
    check(model.finish() == "", "nothing more due after a passing kept end");

    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    model.abort(8);
    check(model.on_done(21, MODEL_ABORTED) != "", "kept end with ABORTED caught");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.on_done(20, MODEL_PASS) != "", "kept end on the wrong edge caught");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.finish() != "", "missing kept end caught");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    void'(model.on_done(21, MODEL_PASS));
    check(model.on_done(26, MODEL_PASS) != "", "doubled end caught");

    model = new(5, 6, 1, MODEL_FAIL, 1, 1, MODEL_CRC);
    model.request(8);
    model.abort(8);
    check(model.ends_due() == 1, "abort in the request's cycle drops it");
    check(model.on_done(21, MODEL_FAIL) == "", "failing kept end");
    check(model.on_report(MODEL_FAIL, 0) != "", "report with the wrong interval caught");

    model = new(5, 6, 1, MODEL_FAIL, 1, 1, MODEL_CRC);
    model.request(8);
    model.abort(7);
    check(model.request_pending(), "lost abort leaves the request pending behind the report");
    model.abort(32);
    check(model.ends_due() == 2, "a later abort cancels the pending request");
    check(model.on_done(21, MODEL_FAIL) == "", "failing kept end before the cancel");
    check(model.on_done(33, MODEL_ABORTED) == "", "cancel after the kept end");
    check(model.on_report(MODEL_FAIL, 1) == "", "kept end's report");
    check(model.finish() == "", "nothing more due after the cancel");

    model = new(5, 6, 1, MODEL_FAIL, 1, 1, MODEL_CRC);
    model.request(8);
    model.abort(9);
    check(model.on_done(13, MODEL_ABORTED) == "", "cancel ahead of the kept end");
    check(model.on_report(MODEL_ABORTED, 0) != "", "report for a cancel caught");

    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    model.request(8);
    model.abort(7);
    check(model.on_done(21, MODEL_PASS) == "", "kept end ahead of the admitted request");
    check(model.on_done(21 + 20, MODEL_CRC) == "", "admitted request ends after the kept end");
    check(model.finish() != "", "missing report of the admitted request caught");
    check(model.on_report(MODEL_CRC, 0) == "" && model.finish() == "", "CRC report");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    model.request(8);
    check(model.on_done(19, MODEL_CRC) != "", "admission before the kept end caught");

    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    model.request(8);
    model.abort(13);
    check(model.ends_due() == 2 && model.request_state == blh_kept_end_model::REQUEST_CANCELLED,
          "abort acting before the end leaves cancels");
    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    model.request(8);
    model.abort(14);
    check(model.ends_due() == 2 && model.request_state == blh_kept_end_model::REQUEST_OPEN,
          "later abort may meet the admitted request");

    model = new(5, 6, 1, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.on_status(6, 0) == "", "STATUS before the internal reset is free");
    check(model.on_status(7, 0) != "", "bit 4 clear in the internal reset caught");
    check(model.on_status(16, 0) != "", "bit 4 clear before the end was sent caught");
    check(model.on_status(17, 0) == "", "bit 4 clear after the end was sent");
    check(model.on_status(19, 1) != "", "bit 4 set again caught");

    // Three reach stages, a one-cycle pulse (H' 7) and L of 8: the edges
    // move with S, and the internal reset asserts after edge 8
    model = new(7, 8, 3, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.first_taken_edge() == 10 && model.leave_edge() == 17 && model.kept_edge() == 25,
          "edges of the kept end at three reach stages");
    check(model.on_status(8, 0) == "", "STATUS free up to edge 8 at three reach stages");
    check(model.on_status(9, 0) != "", "bit 4 clear after edge 8 caught at three reach stages");
    check(model.on_done(25, MODEL_PASS) == "" && model.finish() == "",
          "kept end at three reach stages");

    // Beyond four stages the thaw follows edge H' + 4 + S: six stages, a
    // long pulse (H' 12) and L of 11
    model = new(12, 11, 6, MODEL_PASS, 0, 0, MODEL_CRC);
    check(model.first_taken_edge() == 15 && model.leave_edge() == 24 && model.kept_edge() == 35,
          "edges of the kept end at six reach stages");
  endtask

  initial begin
    $display("Reference model self-test, %0d chains, %0d lanes, %0d domains", CHAINS, LANES,
             DOMAINS);
    test_crc();
    test_ring();
    test_prpg();
    test_compactor();
    test_misr();
    test_timing();
    test_generic_part();
    test_run_hand();
    test_run_defect();
    test_run_x();
    test_run_ate();
    test_scheduler();
    test_scheduler_traffic();
    test_kept_end();
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end
endmodule
