// Compactor and MISR unit testbench

module blh_compactor_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned GROUPS = NUM_CHANNELS / 8;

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
  logic [63:0] goldens[$];
  logic [63:0] model_misr;
  logic [NUM_CHAINS-1:0] model_pattern_mask;
  int errors;
  int lane_checks;
  int beat_checks;
  int signature_checks;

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

  // Lanes of one chain from the pair list (1,2) ... (6,7)
  function automatic void spec_lanes(input int chain, output int lane[3]);
    int a;
    int g;
    int pair_number;
    int d1;
    int d2;
    int count;
    a = chain % 8;
    g = chain / 8;
    pair_number = g % 21;
    count = 0;
    d1 = 0;
    d2 = 0;
    for (int first_offset = 1; first_offset <= 6; first_offset++) begin
      for (int second_offset = first_offset + 1; second_offset <= 7; second_offset++) begin
        if (count == pair_number) begin
          d1 = first_offset;
          d2 = second_offset;
        end
        count++;
      end
    end
    lane[0] = 8 * (g % GROUPS) + a % 8;
    lane[1] = 8 * ((g + 1) % GROUPS) + (a + d1) % 8;
    lane[2] = 8 * ((g + 2) % GROUPS) + (a + d2) % 8;
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] spec_compact(input logic [NUM_CHAINS-1:0] bits,
                                                           input logic [NUM_CHAINS-1:0] mask);
    logic [NUM_CHANNELS-1:0] lanes;
    int lane[3];
    lanes = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (!mask[chain]) begin
        spec_lanes(chain, lane);
        for (int k = 0; k < 3; k++) begin
          lanes[lane[k]] ^= bits[chain];
        end
      end
    end
    return lanes;
  endfunction

  function automatic logic [63:0] spec_misr(input logic [63:0] state,
                                            input logic [NUM_CHANNELS-1:0] lanes);
    logic [63:0] vector;
    vector = '0;
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      vector[lane*64/NUM_CHANNELS] = lanes[lane];
    end
    return {state[62:0], 1'b0} ^ (state[63] ? 64'h1B : 64'h0) ^ vector;
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] spec_fold(input logic [NUM_CHANNELS-1:0] lanes,
                                                        input int width);
    logic [NUM_CHANNELS-1:0] word;
    word = '0;
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      word[lane%width] ^= lanes[lane];
    end
    return word;
  endfunction

  // Drive one sample and predict what it produces
  task automatic do_sample(input logic count_it, input logic end_it, input logic is_first);
    logic [  NUM_CHAINS-1:0] bits;
    logic [  NUM_CHAINS-1:0] mask;
    logic [NUM_CHANNELS-1:0] lanes;
    for (int word = 0; word < NUM_CHAINS / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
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
    lanes = spec_compact(bits, mask);
    expected_lanes.push_back(lanes);
    if (cfg_ate && count_it) begin
      expected_beats.push_back(spec_fold(lanes, 8 << cfg_ate_count_log2));
    end
    if (misr_en) begin
      model_misr = spec_misr(model_misr, lanes);
      if (sig_end) begin
        expected_signatures.push_back(model_misr);
        model_misr = '0;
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

  // Check lanes, beats and signatures in order
  always @(negedge clk) begin
    if (rst_n && valid_q1) begin
      lane_checks++;
      if (expected_lanes.size() == 0 || lanes_q1 !== expected_lanes[0]) begin
        errors++;
        if (errors < 10) $display("ERROR lanes %h", lanes_q1);
      end
      if (expected_lanes.size() != 0) void'(expected_lanes.pop_front());
    end
    if (rst_n && ate_beat.valid) begin
      beat_checks++;
      if (expected_beats.size() == 0 || ate_beat.data !== expected_beats[0]) begin
        errors++;
        if (errors < 10) $display("ERROR ATE beat %h", ate_beat.data);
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
    model_misr = '0;
    model_pattern_mask = '0;
    for (int word = 0; word < NUM_CHAINS / 32; word++) begin
      cfg_chain_mask[word*32+:32] = $urandom & $urandom;
      next_mask[word*32+:32] = $urandom;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Single chains reach exactly three lanes, distinct modulo 8
    $display("compactor: single-chain lane check");
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      int lane[3];
      spec_lanes(chain, lane);
      if (lane[0] % 8 == lane[1] % 8 || lane[0] % 8 == lane[2] % 8 || lane[1] % 8 == lane[2] % 8
          || lane[0] != compactor_lane(
              chain, 0
          ) || lane[1] != compactor_lane(
              chain, 1
          ) || lane[2] != compactor_lane(
              chain, 2
          )) begin
        errors++;
        $display("ERROR chain %0d lanes %0d %0d %0d", chain, lane[0], lane[1], lane[2]);
      end
    end

    // BIST signatures of random length, back to back and with gaps
    $display("compactor: BIST unloads into the MISR");
    for (int signature = 0; signature < 12; signature++) begin
      int length;
      length = 1 + $urandom_range(40);
      for (int shift = 0; shift < length; shift++) begin
        do_sample(1'b1, shift == length - 1, shift == 0);
        if ($urandom_range(3) == 0) @(negedge clk);
      end
      repeat ($urandom_range(2)) do_sample(1'b0, 1'b0, 1'b0);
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
            do_sample(1'b1, 1'b0, shift == 0);
            if (shift == 2) begin
              for (int word = 0; word < NUM_CHAINS / 32; word++) begin
                next_mask[word*32+:32] = $urandom;
              end
            end
          end
        end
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
    if (errors == 0 && lane_checks > 100 && signature_checks == 12 && beat_checks > 50) begin
      $display("PASS blh_compactor_tb");
      $finish;
    end else begin
      $display("FAIL blh_compactor_tb");
      $fatal(1);
    end
  end

endmodule
