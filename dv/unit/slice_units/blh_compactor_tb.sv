// Compactor and MISR unit testbench

module blh_compactor_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_model_pkg::*;

  logic clk;
  logic rst_n;
  logic active;
  logic cfg_ate;
  logic [1:0] cfg_ate_count_log2;
  logic [NUM_CHAINS-1:0] cfg_chain_mask;
  logic sample;
  logic misr_en;
  logic sig_end;
  logic ate_out;
  logic first;
  logic rerun;
  logic [INTERVAL_W-1:0] interval;
  logic [PATTERN_W-1:0] pattern;
  logic [NUM_CHAINS-1:0] scan_out;
  blh_comp_strobe_t strobe;
  logic [NUM_CHAINS-1:0] next_mask;
  logic mask_take;
  logic valid_q1;
  logic misr_en_q1;
  logic sig_end_q1;
  logic rerun_q1;
  logic [INTERVAL_W-1:0] interval_q1;
  logic [PATTERN_W-1:0] pattern_q1;
  logic [NUM_CHANNELS-1:0] lanes_q1;
  blh_comp_lanes_t comp_lanes_q1;
  blh_ate_beat_t ate_beat;
  logic [63:0] golden;
  logic result_valid;
  logic result_rerun;
  logic result_mismatch;
  logic [INTERVAL_W-1:0] result_interval;
  logic [PATTERN_W-1:0] result_pattern;
  logic [63:0] result_signature;
  blh_sig_result_t result;

  logic [NUM_CHANNELS-1:0] expected_lanes[$];
  logic [NUM_CHANNELS-1:0] expected_beats[$];
  logic [63:0] expected_signatures[$];
  logic [NUM_CHAINS-1:0] model_pattern_mask;
  int errors;
  int samples;
  int beats;
  int lane_checks;
  int beat_checks;
  int signature_checks;

  // Reference model of the compactor and the MISR
  blh_compactor_model compactor_model = new();
  blh_misr_model misr_model = new();

  assign strobe = '{
          sample : sample,
          misr_en: misr_en,
          sig_end: sig_end,
          ate_out: ate_out,
          first: first,
          rerun: rerun,
          interval: interval,
          pattern: pattern
      };

  blh_compactor compactor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_ate              (cfg_ate),
      .cfg_ate_count_log2   (cfg_ate_count_log2),
      .cfg_chain_mask       (cfg_chain_mask),
      .clk_comp_strobe      (strobe),
      .part_scan_out        (scan_out),
      .decomp_comp_mask     (next_mask),
      .comp_decomp_mask_take(mask_take),
      .comp_misr_lanes_q1   (comp_lanes_q1),
      .comp_up_ate_out_q2   (ate_beat)
  );

  blh_misr misr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_misr_active      (active),
      .comp_misr_lanes_q1   (comp_lanes_q1),
      .seq_misr_golden      (golden),
      .misr_seq_result_valid(result_valid),
      .misr_seq_result      (result),
      .misr_seq_golden_take ()
  );

  // Fields of the lane and result buses
  assign valid_q1 = comp_lanes_q1.valid;
  assign misr_en_q1 = comp_lanes_q1.misr_en;
  assign sig_end_q1 = comp_lanes_q1.sig_end;
  assign rerun_q1 = comp_lanes_q1.rerun;
  assign interval_q1 = comp_lanes_q1.interval;
  assign pattern_q1 = comp_lanes_q1.pattern;
  assign lanes_q1 = comp_lanes_q1.lanes;
  assign result_rerun = result.rerun;
  assign result_mismatch = result.mismatch;
  assign result_interval = result.interval;
  assign result_pattern = result.pattern;
  assign result_signature = result.signature;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Return random chain bits
  function automatic logic [NUM_CHAINS-1:0] random_chains();
    logic [NUM_CHAINS-1:0] bits;
    for (int word = 0; word < NUM_CHAINS / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return bits;
  endfunction

  // Return one chain alone
  function automatic logic [NUM_CHAINS-1:0] single_chain(input int chain);
    logic [NUM_CHAINS-1:0] bits;
    bits = '0;
    bits[chain] = 1'b1;
    return bits;
  endfunction

  // Drive one sample and predict what it produces
  task automatic do_sample(input logic [NUM_CHAINS-1:0] bits, input logic count_it,
                           input logic end_it, input logic is_first);
    blh_chain_bits_t mask;
    blh_lane_bits_t  lanes;
    scan_out = bits;
    sample = 1'b1;
    misr_en = count_it && !cfg_ate;
    ate_out = count_it && cfg_ate;
    sig_end = end_it && !cfg_ate;
    first = is_first && count_it;
    if (cfg_ate && first) begin
      model_pattern_mask = next_mask;
    end
    mask  = cfg_ate ? model_pattern_mask : cfg_chain_mask;
    lanes = compactor_model.compact(bits, mask);
    expected_lanes.push_back(lanes);
    samples++;
    if (cfg_ate && count_it) begin
      expected_beats.push_back(blh_compactor_model::fold(lanes, 8 << cfg_ate_count_log2));
      beats++;
    end
    if (misr_en) begin
      misr_model.step(lanes);
      if (sig_end) begin
        expected_signatures.push_back(misr_model.state);
        misr_model.clear();
      end
    end
    @(negedge clk);
    sample = 1'b0;
    misr_en = 1'b0;
    ate_out = 1'b0;
    sig_end = 1'b0;
    first = 1'b0;
    scan_out = 'x;
  endtask

  // Change the static mask between idle cycles, as between runs
  task automatic set_chain_mask(input logic [NUM_CHAINS-1:0] mask);
    repeat (2) @(negedge clk);
    cfg_chain_mask = mask;
    repeat (2) @(negedge clk);
  endtask

  // Set the next pattern mask between idle cycles
  task automatic set_pattern_mask(input logic [NUM_CHAINS-1:0] mask);
    repeat (2) @(negedge clk);
    next_mask = mask;
    repeat (2) @(negedge clk);
  endtask

  // Check lanes, beats and signatures in order
  always @(negedge clk) begin
    if (rst_n && valid_q1) begin
      lane_checks++;
      if (expected_lanes.size() == 0 || lanes_q1 !== expected_lanes[0]) begin
        errors++;
        if (errors < 10)
          $display("ERROR lanes %h at %0d, model %h", lanes_q1, lane_checks, expected_lanes[0]);
      end
      if (expected_lanes.size() != 0) void'(expected_lanes.pop_front());
    end
    if (rst_n && ate_beat.valid) begin
      beat_checks++;
      if (expected_beats.size() == 0 || ate_beat.data !== expected_beats[0]) begin
        errors++;
        if (errors < 10)
          $display("ERROR beat %h at %0d, model %h", ate_beat.data, beat_checks, expected_beats[0]);
      end
      if (expected_beats.size() != 0) void'(expected_beats.pop_front());
    end
    if (rst_n && result_valid) begin
      signature_checks++;
      if (expected_signatures.size() == 0 || result_signature !== expected_signatures[0]
          || result_mismatch !== (expected_signatures[0] != golden)) begin
        errors++;
        if (errors < 10)
          $display("ERROR signature %h mismatch %b", result_signature, result_mismatch);
      end
      if (expected_signatures.size() != 0) void'(expected_signatures.pop_front());
    end
    // Offer the right golden for even signatures and a wrong one for odd
    if (expected_signatures.size() != 0) begin
      golden = expected_signatures[0] ^ ((signature_checks % 2 == 0) ? 64'd0 : '1);
    end
  end

  initial begin
    rst_n = 1'b0;
    active = 1'b1;
    errors = 0;
    lane_checks = 0;
    beat_checks = 0;
    signature_checks = 0;
    cfg_ate = 1'b0;
    cfg_ate_count_log2 = '0;
    sample = 1'b0;
    misr_en = 1'b0;
    sig_end = 1'b0;
    ate_out = 1'b0;
    first = 1'b0;
    rerun = 1'b0;
    interval = '0;
    pattern = '0;
    golden = '0;
    samples = 0;
    beats = 0;
    misr_model.clear();
    model_pattern_mask = '0;
    cfg_chain_mask = '0;
    next_mask = random_chains();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Check the package lane function against the model
    $display("compactor: lane function against the model");
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      int unsigned lane[3];
      for (int k = 0; k < 3; k++) begin
        lane[k] = blh_compactor_model::lane(chain, k);
        if (compactor_lane(chain, k) != lane[k]) begin
          errors++;
          $display("ERROR chain %0d lane %0d is %0d, model %0d", chain, k, compactor_lane(chain, k
                   ), lane[k]);
        end
      end
      if (lane[0] % 8 == lane[1] % 8 || lane[0] % 8 == lane[2] % 8 || lane[1] % 8 == lane[2] % 8)
      begin
        errors++;
        $display("ERROR model lanes of chain %0d not distinct modulo 8", chain);
      end
    end

    // Drive each chain alone unmasked, masked, and with every other chain masked
    $display("compactor: single chains under clear, own and inverted masks");
    for (int mask_kind = 0; mask_kind < 3; mask_kind++) begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        logic [NUM_CHAINS-1:0] single;
        single = single_chain(chain);
        set_chain_mask(mask_kind == 0 ? '0 : (mask_kind == 1 ? single : ~single));
        do_sample(single, 1'b0, 1'b0, 1'b0);
      end
    end

    // Drive all chains set, and random chains under clear, full and random masks
    $display("compactor: all chains under clear, full and random masks");
    set_chain_mask('0);
    do_sample('1, 1'b0, 1'b0, 1'b0);
    repeat (16) do_sample(random_chains(), 1'b0, 1'b0, 1'b0);
    set_chain_mask('1);
    do_sample('1, 1'b0, 1'b0, 1'b0);
    repeat (16) do_sample(random_chains(), 1'b0, 1'b0, 1'b0);
    for (int mask_trial = 0; mask_trial < 8; mask_trial++) begin
      set_chain_mask(random_chains());
      repeat (8) do_sample(random_chains(), 1'b0, 1'b0, 1'b0);
    end
    set_chain_mask(random_chains() & random_chains());

    // BIST signatures of random length, back to back and with gaps
    $display("compactor: BIST unloads into the MISR");
    for (int signature = 0; signature < 12; signature++) begin
      int length;
      length = 1 + $urandom_range(40);
      for (int shift = 0; shift < length; shift++) begin
        do_sample(random_chains(), 1'b1, shift == length - 1, shift == 0);
        if ($urandom_range(3) == 0) @(negedge clk);
      end
      repeat ($urandom_range(2)) do_sample(random_chains(), 1'b0, 1'b0, 1'b0);
    end
    repeat (8) @(negedge clk);

    // ATE unloads at every owned width, with a new mask per unload
    $display("compactor: ATE unloads with per-pattern masks");
    cfg_ate = 1'b1;
    for (int width_code = 0; width_code < 3; width_code++) begin
      if ((8 << width_code) <= NUM_CHANNELS) begin
        // Change the width only once the pipeline is empty, as between runs
        repeat (4) @(negedge clk);
        cfg_ate_count_log2 = 2'(width_code);
        for (int unload = 0; unload < 4; unload++) begin
          for (int shift = 0; shift < 20; shift++) begin
            do_sample(random_chains(), 1'b1, 1'b0, shift == 0);
            if (shift == 2) begin
              next_mask = random_chains();
            end
          end
        end

        // Unload each chain alone under a clear, a full and a random pattern mask
        for (int mask_kind = 0; mask_kind < 3; mask_kind++) begin
          set_pattern_mask(mask_kind == 0 ? '0 : (mask_kind == 1 ? '1 : random_chains()));
          for (int chain = 0; chain < NUM_CHAINS; chain++) begin
            do_sample(single_chain(chain), 1'b1, 1'b0, chain == 0);
          end
        end
        next_mask = random_chains();
      end
    end
    repeat (8) @(negedge clk);

    if (expected_lanes.size() != 0 || expected_beats.size() != 0
        || expected_signatures.size() != 0) begin
      errors++;
      $display("ERROR outputs missing");
    end
    $display("compactor: %0d lane, %0d beat, %0d signature checks, %0d errors", lane_checks,
             beat_checks, signature_checks, errors);
    if (errors == 0 && samples > 0 && lane_checks == samples && beat_checks == beats
        && signature_checks == 12) begin
      $display("PASS blh_compactor_tb");
      $finish;
    end else begin
      $display("FAIL blh_compactor_tb");
      $fatal(1);
    end
  end

endmodule
