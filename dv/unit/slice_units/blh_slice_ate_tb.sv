// Slice ATE-mode testbench

module blh_slice_ate_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_model_pkg::*;

  localparam int unsigned LENGTH = 12;
  localparam int unsigned INTERVALS = 2;
  localparam int unsigned WIDTH = NUM_CHANNELS;
  localparam int unsigned MASK_WORDS_PER_UNLOAD = NUM_CHAINS / WIDTH;
  localparam int unsigned INIT_CYCLES = 3;
  localparam int unsigned OUT_CREDIT_LATENCY = 3;
  localparam int unsigned TABLE_LATENCY = 6;
  localparam int unsigned CREDIT_LATENCY = 5;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned PART = 0;

  typedef logic [NUM_CHAINS-1:0] chain_state_t[LENGTH];

  logic [NUM_CHANNELS-1:0] in_stream[$];
  logic [NUM_CHANNELS-1:0] expected_out[$];
  logic [NUM_CHAINS-1:0] unload_mask;
  int in_credits;
  int out_words;
  int patterns_of[INTERVALS];
  blh_fail_record_t records[$];
  int errors;

  `include "blh_slice_unit_common.svh"
  `include "blh_slice_unit_domains.svh"

  function automatic logic [NUM_CHANNELS-1:0] random_word();
    return NUM_CHANNELS'({$urandom, $urandom});
  endfunction

  // Output word of one unload shift under the current unload mask
  function automatic logic [NUM_CHANNELS-1:0] unload_word(input logic [NUM_CHAINS-1:0] bits);
    return compactor_model.fold(compactor_model.compact(bits, unload_mask), WIDTH);
  endfunction

  // Build the input stream and the output words it must produce
  task automatic build_stream();
    chain_state_t pos;
    chain_state_t loaded;
    chain_state_t response;
    logic have_response;
    int total;
    total = 0;
    for (int interval = 0; interval < INTERVALS; interval++) total += patterns_of[interval];
    have_response = 1'b0;
    for (int pattern = 0; pattern <= total; pattern++) begin
      // Mask words for the unload during this load
      if (pattern > 0) begin
        for (int word = 0; word < MASK_WORDS_PER_UNLOAD; word++) begin
          logic [NUM_CHANNELS-1:0] mask_word;
          mask_word = random_word() & random_word();
          in_stream.push_back(mask_word);
          for (int b = 0; b < WIDTH; b++) unload_mask[word*WIDTH+b] = mask_word[b];
        end
      end
      if (pattern == total) begin
        for (int j = 0; j < LENGTH; j++) expected_out.push_back(unload_word(response[j]));
        break;
      end
      prpg_model.clear();
      for (int step = 0; step < INIT_CYCLES + LENGTH; step++) begin
        logic [NUM_CHANNELS-1:0] word;
        logic [  NUM_CHAINS-1:0] bits;
        word = random_word();
        in_stream.push_back(word);
        bits = prpg_model.step_ate(word, WIDTH);
        if (step >= INIT_CYCLES) loaded[step-INIT_CYCLES] = bits;
      end
      if (have_response) begin
        for (int j = 0; j < LENGTH; j++) expected_out.push_back(unload_word(response[j]));
      end
      pos = loaded;
      capture_response(pos);
      response = pos;
      have_response = 1'b1;
    end
  endtask

  // Central side: table replies, ATE input with credits, ATE output with credits
  always @(posedge clk) begin
    down.table_rsp.valid <= 1'b0;
    down.ate_in.valid <= 1'b0;
    down.ate_out_credit <= 1'b0;
    if (rst_n && up.prefetch.valid) answer_prefetch(TABLE_LATENCY);
    if (rst_n && up.ate_in_credit) in_credits = in_credits + 1;
    if (rst_n && up.status.ate_active && in_credits > 0 && in_stream.size() != 0 && $urandom_range(
            3
        ) != 0) begin
      down.ate_in.valid <= 1'b1;
      down.ate_in.data  <= in_stream.pop_front();
      in_credits = in_credits - 1;
    end
    if (rst_n && up.ate_out.valid) begin
      out_words++;
      if (expected_out.size() == 0 || (up.ate_out.data & NUM_CHANNELS'((64'd1 << WIDTH) - 1))
          !== expected_out[0]) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR output word %0d %h expected %h",
              out_words,
              up.ate_out.data,
              expected_out.size() ? expected_out[0] : 'x
          );
      end
      if (expected_out.size() != 0) void'(expected_out.pop_front());
      fork
        begin
          repeat (OUT_CREDIT_LATENCY + $urandom_range(4)) @(posedge clk);
          down.ate_out_credit <= 1'b1;
        end
      join_none
    end
  end

  initial begin
    int waited;
    int total_words;
    blh_slice_done_t done;
    errors = 0;
    cycle = 0;
    out_words = 0;
    in_credits = ATE_FIFO_DEPTH;
    rst_n = 1'b0;
    snap_word = '0;
    down = '0;
    unload_mask = '0;
    set_domain_masks();
    for (int j = 0; j < LENGTH; j++) chain_pos[j] = '0;
    glb_cfg = '{
        rerun_limit: 24'hFFFFFF,
        log_stall_limit: 16'd256,
        reset_timeout: 16'hFFFF,
        quiesce_timeout: 16'hFFFF
    };

    // Run configuration
    cfg = '0;
    cfg.mode = MODE_ATE;
    cfg.num_intervals_m1 = INTERVAL_W'(INTERVALS - 1);
    cfg.divider_m1 = 3'd1;
    cfg.chain_len_m1 = LEN_W'(LENGTH - 1);
    cfg.dead_pre = 4'd1;
    cfg.dead_post = 4'd2;
    cfg.ate_init_cycles = 4'(INIT_CYCLES);
    cfg.ate_group_base = '0;
    cfg.ate_group_count_log2 = 2'($clog2(NUM_CHANNELS / 8));
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      cfg.pulses[domain]  = 3'(2 - domain % 2);
      cfg.stagger[domain] = 4'(domain);
      cfg.ratio[domain]   = RATIO_1;
    end
    patterns_of[0] = 2;
    patterns_of[1] = 3;
    for (int interval = 0; interval < MAX_INTERVALS; interval++) begin
      table_entries[interval] = '0;
      table_entries[interval].seed = {$urandom, $urandom};
      if (interval < INTERVALS) begin
        table_entries[interval].ctrl.patterns_m1 = PATTERN_W'(patterns_of[interval] - 1);
      end
      table_entries[interval].ctrl.tp_en = NUM_TP'(interval + 1);
      table_entries[interval].ctrl.weight_en = 1'b1;
      table_entries[interval].ctrl.hold_threshold = 4'd9;
    end
    build_stream();
    total_words = expected_out.size();
    $display("slice ATE: %0d input words, %0d output words expected", in_stream.size(),
             total_words);

    release_reset();
    send_snapshot();
    start_run();

    waited = 0;
    while (!up.status.done.valid && waited < TIMEOUT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    done = up.status.done;
    repeat (20) @(negedge clk);
    if (waited >= TIMEOUT_CYCLES) begin
      errors++;
      $display("ERROR run never ended, %0d input words left, %0d output words seen",
               in_stream.size(), out_words);
    end
    $display("slice ATE: done after %0d cycles, result %0d, %0d output words", waited, done.result,
             out_words);
    if (done.result != RESULT_PASS || out_words != total_words || in_stream.size() != 0) begin
      errors++;
      $display("ERROR expected PASS with every word");
    end
    if (scan_en || clamp || reset_req || quiesce_req || cg_en != '1 || scan_in != '0) begin
      errors++;
      $display("ERROR partition not back at mission values");
    end

    if (errors == 0) begin
      $display("PASS blh_slice_ate_tb");
      $finish;
    end else begin
      $display("FAIL blh_slice_ate_tb");
      $fatal(1);
    end
  end

endmodule
