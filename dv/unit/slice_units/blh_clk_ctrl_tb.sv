// Clock controller unit testbench

module blh_clk_ctrl_tb;
  import blh_build_pkg::*;
  import blh_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned REF_PHASE = 1;
  localparam int unsigned PRPG_LEAD = 3;
  localparam int unsigned OVERHEAD_TARGET = 8;

  logic clk;
  logic rst_n;
  logic phase_ref;
  logic cfg_ate;
  logic [2:0] cfg_divider_m1;
  logic [NUM_DOMAINS-1:0][1:0] cfg_ratio;
  logic [NUM_DOMAINS-1:0][3:0] cfg_stagger;
  logic [NUM_DOMAINS-1:0][2:0] cfg_pulses;
  logic [3:0] cfg_dead_pre;
  logic [3:0] cfg_dead_post;
  logic [LEN_W-1:0] cfg_chain_len_m1;
  logic [3:0] cfg_ate_init_cycles;
  logic [SE_DEPTH_W-1:0] cfg_se_depth;
  logic run;
  logic stop;
  logic hold;
  logic cmd_valid;
  logic cmd_ready;
  logic cmd_flush;
  logic cmd_reseed;
  logic [INTERVAL_W-1:0] cmd_interval;
  logic [PATTERN_W-1:0] cmd_pattern;
  logic cmd_sig_end;
  logic cmd_pass_start;
  logic [NUM_TP-1:0] cmd_tp_en;
  blh_pat_cmd_msg_t cmd;
  blh_clk_run_ctrl_t run_ctrl;
  blh_clk_run_status_t run_status;
  logic prpg_step;
  logic prpg_flush;
  logic prpg_reseed;
  blh_comp_strobe_t strobe;
  logic sample;
  logic sample_misr_en;
  logic sample_sig_end;
  logic [INTERVAL_W-1:0] sample_interval;
  logic [PATTERN_W-1:0] sample_pattern;
  logic seq_scan_en;
  logic [NUM_TP-1:0] seq_tp_en;
  logic [NUM_DOMAINS-1:0] seq_cg_en;
  logic idle;
  logic stopped;
  logic drained;
  logic load_ready;
  logic port_scan_en;
  logic [SE_DEPTH_MAX-1:0] cell_pipe;
  logic cell_scan_en;
  logic [NUM_DOMAINS-1:0] port_cg_en;
  logic [NUM_TP-1:0] port_tp_en;
  logic unused_outputs;

  // Recorded waveform
  logic trace_scan_en[MAX_CYCLES];
  logic [NUM_DOMAINS-1:0] trace_cg[MAX_CYCLES];
  logic trace_step[MAX_CYCLES];
  logic trace_reseed[MAX_CYCLES];
  logic trace_flush[MAX_CYCLES];
  logic trace_sample[MAX_CYCLES];
  logic trace_misr_en[MAX_CYCLES];
  logic trace_sig_end[MAX_CYCLES];
  logic trace_hold[MAX_CYCLES];
  logic trace_stopped[MAX_CYCLES];
  int cycle;
  int errors;
  int checks;
  int worst_overhead;
  int measured_overhead;
  int pushed;
  int total_commands;
  int patterns_per_interval;

  blh_clk_ctrl dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .phase_ref            (phase_ref),
      .cfg_ate              (cfg_ate),
      .cfg_divider_m1       (cfg_divider_m1),
      .cfg_ratio            (cfg_ratio),
      .cfg_stagger          (cfg_stagger),
      .cfg_pulses           (cfg_pulses),
      .cfg_dead_pre         (cfg_dead_pre),
      .cfg_dead_post        (cfg_dead_post),
      .cfg_se_depth         (cfg_se_depth),
      .cfg_chain_len_m1     (cfg_chain_len_m1),
      .cfg_ate_init_cycles  (cfg_ate_init_cycles),
      .seq_clk_ctrl         (run_ctrl),
      .seq_clk_cmd          (cmd),
      .clk_seq_cmd_ready    (cmd_ready),
      .decomp_clk_in_valid  (1'b0),
      .decomp_clk_in_data   ('0),
      .clk_decomp_in_pop    (),
      .decomp_clk_mask_ready(1'b1),
      .clk_decomp_mask_claim(),
      .decomp_clk_out_room  (1'b1),
      .clk_decomp_out_take  (),
      .clk_decomp_out_cancel(),
      .clk_prpg_step        (prpg_step),
      .clk_prpg_flush       (prpg_flush),
      .clk_prpg_clear       (),
      .clk_prpg_reseed      (prpg_reseed),
      .clk_prpg_seed        (),
      .clk_prpg_threshold   (),
      .clk_prpg_weight_en   (),
      .clk_prpg_inject      (),
      .clk_comp_strobe      (strobe),
      .clk_seq_scan_en      (seq_scan_en),
      .clk_seq_tp_en        (seq_tp_en),
      .clk_seq_cg_en        (seq_cg_en),
      .clk_seq_status       (run_status)
  );

  assign sample = strobe.sample;
  assign sample_misr_en = strobe.misr_en;
  assign sample_sig_end = strobe.sig_end;
  assign sample_interval = strobe.interval;
  assign sample_pattern = strobe.pattern;

  // Pattern command bus
  assign cmd = '{
          valid: cmd_valid,
          cmd: '{
              flush: cmd_flush,
              reseed: cmd_reseed,
              seed: 64'h1,
              threshold: 4'd0,
              weight_en: 1'b0,
              tp_en: cmd_tp_en,
              interval: cmd_interval,
              pattern: cmd_pattern,
              sig_end: cmd_sig_end,
              rerun: 1'b0,
              pass_start: cmd_pass_start
          }
      };

  // Run control and status
  assign run_ctrl = '{run: run, stop: stop, hold: hold, record_block: 1'b0, record_room: 1'b1};
  assign idle = run_status.idle;
  assign stopped = run_status.stopped;
  assign drained = run_status.drained;
  assign load_ready = run_status.load_ready;

  // Partition guard output register
  always_ff @(posedge clk) begin
    port_scan_en <= seq_scan_en;
    port_cg_en   <= seq_cg_en;
    port_tp_en   <= seq_tp_en;
  end

  // Scan-enable pipeline in the partition, reset with it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_pipe <= '0;
    end else begin
      cell_pipe <= {cell_pipe[SE_DEPTH_MAX-2:0], port_scan_en};
    end
  end

  assign cell_scan_en   = (cfg_se_depth == '0) ? port_scan_en : cell_pipe[cfg_se_depth-1];

  assign unused_outputs = ^{sample_interval, sample_pattern, port_tp_en, drained, load_ready};

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    phase_ref <= ((cycle % 4) == REF_PHASE);
    if (cycle < MAX_CYCLES) begin
      trace_scan_en[cycle] = cell_scan_en;
      trace_cg[cycle] = port_cg_en;
      trace_step[cycle] = prpg_step;
      trace_reseed[cycle] = prpg_step && prpg_reseed;
      trace_flush[cycle] = prpg_step && prpg_flush;
      trace_sample[cycle] = sample;
      trace_misr_en[cycle] = sample && sample_misr_en;
      trace_sig_end[cycle] = sample && sample_sig_end;
      trace_hold[cycle] = hold;
      trace_stopped[cycle] = stopped;
    end
  end

  // Offer commands: patterns, then the flush
  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      pushed <= pushed + 1;
    end
  end

  always @(negedge clk) begin
    cmd_valid <= 1'b0;
    if (run && pushed < total_commands) begin
      cmd_valid <= 1'b1;
      cmd_flush <= (pushed == total_commands - 1);
      cmd_interval <= INTERVAL_W'(pushed / patterns_per_interval);
      cmd_pattern <= PATTERN_W'(pushed % patterns_per_interval);
      cmd_reseed <= (pushed % patterns_per_interval == 0);
      cmd_sig_end <= (pushed % patterns_per_interval == patterns_per_interval - 1);
      cmd_pass_start <= (pushed == 0);
      cmd_tp_en <= NUM_TP'(pushed / patterns_per_interval + 1);
    end
  end

  function automatic int ratio_of(input int domain);
    return 1 << cfg_ratio[domain];
  endfunction

  function automatic bit is_edge(input int at, input int ratio);
    return ((at - REF_PHASE) % ratio) == 0;
  endfunction

  function automatic int ratio_max();
    int result;
    result = 1;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (ratio_of(domain) > result) result = ratio_of(domain);
    end
    return result;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors < 12) $display("ERROR %s", text);
  endtask

  // Reset the controller, clear the traces and start a run of the given commands
  task automatic restart(input int per_interval, input int commands);
    patterns_per_interval = per_interval;
    total_commands = commands;
    pushed = 0;
    cmd_valid = 1'b0;
    hold = 1'b0;
    stop = 1'b0;
    run = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    for (int at = 0; at < MAX_CYCLES; at++) begin
      trace_scan_en[at] = 1'b0;
      trace_cg[at] = '0;
      trace_step[at] = 1'b0;
      trace_sample[at] = 1'b0;
    end
    repeat (5) @(negedge clk);
    run = 1'b1;
  endtask

  // Run one configuration and check the port waveform against the rules
  task automatic run_case(input string name, input int patterns, input int per_interval,
                          input bit with_hold);
    int divider;
    int length;
    int end_cycle;
    bit pulse_at[MAX_CYCLES][NUM_DOMAINS];
    bit shift_at[MAX_CYCLES];
    int shifts[$];
    int expected_shifts[$];
    bit expected_pulse[MAX_CYCLES][NUM_DOMAINS];
    bit expected_scan_en[MAX_CYCLES];
    int t;
    int t0;
    int tc;
    int w;
    int first_shift;
    int last_cycle;
    int stop_start;
    int stop_end;
    bit saw_stopped;

    divider = int'(cfg_divider_m1) + 1;
    length  = int'(cfg_chain_len_m1) + 1;
    restart(per_interval, patterns + 1);

    // Optionally hold once in the middle of the run
    stop_start = -1;
    stop_end = -1;
    saw_stopped = 1'b0;
    end_cycle = 0;
    fork
      begin
        if (with_hold) begin
          repeat (40 + $urandom_range(20)) @(negedge clk);
          hold = 1'b1;
          stop_start = cycle;
          repeat (60) @(negedge clk);
          hold = 1'b0;
          stop_end = cycle;
        end
      end
      begin
        int waited;
        waited = 0;
        while ((pushed != total_commands || !drained) && waited < MAX_CYCLES - 200) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= MAX_CYCLES - 200) fail($sformatf("%s: run never drained", name));
        repeat (12) @(negedge clk);
      end
    join
    last_cycle = cycle;
    run = 1'b0;
    repeat (10) @(negedge clk);
    if (!idle) fail($sformatf("%s: not idle after the run", name));
    if (trace_scan_en[cycle-1] !== 1'b0) fail($sformatf("%s: scan_en high after stop", name));

    // Decode pulses: windows of r cycles that end on the domain's edge
    for (int at = 0; at < last_cycle; at++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        int ratio;
        bit whole;
        ratio = ratio_of(domain);
        whole = is_edge(at, ratio) && at >= ratio;
        for (int back = 0; back < ratio && whole; back++) begin
          whole = whole && trace_cg[at-back][domain];
        end
        pulse_at[at][domain] = whole;
      end
    end
    for (int at = 0; at < last_cycle; at++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        int ratio;
        bit covered;
        ratio   = ratio_of(domain);
        covered = 1'b0;
        for (int ahead = 0; ahead < ratio; ahead++) begin
          if (at + ahead < last_cycle && pulse_at[at+ahead][domain]) covered = 1'b1;
        end
        checks++;
        if (trace_cg[at][domain] !== covered) begin
          fail($sformatf(
               "%s: cycle %0d domain %0d cg_en %b outside a whole window",
               name,
               at,
               domain,
               trace_cg[at][domain]
               ));
        end
      end
      shift_at[at] = 1'b1;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        shift_at[at] = shift_at[at] && pulse_at[at][domain];
      end
      shift_at[at] = shift_at[at] && trace_scan_en[at];
      if (shift_at[at]) shifts.push_back(at);
    end

    checks++;
    if (shifts.size() != (patterns + 1) * length) begin
      fail($sformatf(
           "%s: %0d shift pulses, expected %0d", name, shifts.size(), (patterns + 1) * length));
    end

    // Measure the overhead at the scan cells between consecutive loads
    measured_overhead = 0;
    for (
        int pattern = 0; pattern < patterns && shifts.size() == (patterns + 1) * length; pattern++
    ) begin
      int gap;
      gap = shifts[(pattern+1)*length] - shifts[pattern*length+length-1] - divider;
      if (gap > measured_overhead) measured_overhead = gap;
    end
    $display("%s: measured overhead at the scan cells %0d cycles per pattern", name,
             measured_overhead);

    // Step strobes lead each shift pulse by the pattern generator depth
    for (int index = 0; index < shifts.size(); index++) begin
      checks++;
      if (!trace_step[shifts[index]-PRPG_LEAD]) begin
        fail($sformatf("%s: no step %0d cycles before shift %0d", name, PRPG_LEAD, shifts[index]));
      end
      if (!trace_sample[shifts[index]]) begin
        fail($sformatf("%s: no sample strobe at shift %0d", name, shifts[index]));
      end
      if (index / length == 0 && trace_misr_en[shifts[index]]) begin
        fail($sformatf("%s: MISR enabled in the first unload", name));
      end
      if (index / length > 0 && !trace_misr_en[shifts[index]]) begin
        fail($sformatf("%s: MISR off in a counted unload", name));
      end
      if (trace_sig_end[shifts[index]] !== (index / length > 0 && index % length == length - 1
                                            && (index / length - 1) % per_interval
                                            == per_interval - 1)) begin
        fail($sformatf("%s: signature end wrong at shift %0d", name, index));
      end
      if (index % length == 0 && (index / length) % per_interval == 0 && index / length < patterns
          && !trace_reseed[shifts[index]-PRPG_LEAD]) begin
        fail($sformatf("%s: no reseed with the first step of interval at shift %0d", name, index));
      end
    end
    for (int at = 0; at < last_cycle; at++) begin
      int step_matches;
      step_matches = 0;
      if (trace_step[at]) begin
        for (int index = 0; index < shifts.size(); index++) begin
          if (shifts[index] - PRPG_LEAD == at) step_matches++;
        end
        if (step_matches != 1) fail($sformatf("%s: stray step at %0d", name, at));
      end
    end

    // Rebuild the expected schedule from the first shift pulse on
    if (shifts.size() != 0 && !with_hold) begin
      first_shift = shifts[0];
      t = first_shift;
      for (int at = 0; at < MAX_CYCLES; at++) begin
        expected_scan_en[at] = 1'b0;
        for (int domain = 0; domain < NUM_DOMAINS; domain++) expected_pulse[at][domain] = 1'b0;
      end
      for (int pattern = 0; pattern <= patterns; pattern++) begin
        for (int shift = 0; shift < length; shift++) begin
          for (int domain = 0; domain < NUM_DOMAINS; domain++) expected_pulse[t][domain] = 1'b1;
          expected_shifts.push_back(t);
          t0 = t;
          t += divider;
        end
        if (pattern == patterns) break;
        w  = t0 + int'(cfg_dead_pre) + 1;
        tc = w - 1;
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          int x;
          x = w + int'(cfg_stagger[domain]);
          while (!is_edge(x, ratio_of(domain))) x++;
          for (int count = 0; count < int'(cfg_pulses[domain]); count++) begin
            expected_pulse[x][domain] = 1'b1;
            if (x > tc) tc = x;
            x += ratio_of(domain);
          end
        end
        t = tc + int'(cfg_dead_post) + 1;
        while (!is_edge(t, ratio_max())) t++;
        if (t - t0 - divider > worst_overhead) worst_overhead = t - t0 - divider;
      end
      for (int at = first_shift; at <= t0; at++) expected_scan_en[at] = 1'b1;
      // Scan enable is low only from t0 + 1 up to tc of each capture window
      t = first_shift;
      for (int pattern = 0; pattern < patterns; pattern++) begin
        t0 = expected_shifts[pattern*length+length-1];
        w  = t0 + int'(cfg_dead_pre) + 1;
        tc = w - 1;
        for (int at = w; at < expected_shifts[(pattern+1)*length]; at++) begin
          for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
            if (expected_pulse[at][domain]) tc = at;
          end
        end
        for (int at = t0 + 1; at <= tc; at++) expected_scan_en[at] = 1'b0;
      end
      for (int at = first_shift; at <= expected_shifts[expected_shifts.size()-1]; at++) begin
        checks++;
        if (trace_scan_en[at] !== expected_scan_en[at]) begin
          fail($sformatf(
               "%s: cycle %0d scan_en %b expected %b",
               name,
               at,
               trace_scan_en[at],
               expected_scan_en[at]
               ));
        end
        for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
          checks++;
          if (pulse_at[at][domain] !== expected_pulse[at][domain]) begin
            fail($sformatf(
                 "%s: cycle %0d domain %0d pulse %b expected %b",
                 name,
                 at,
                 domain,
                 pulse_at[at][domain],
                 expected_pulse[at][domain]
                 ));
          end
        end
      end
    end

    // A hold stops shifting outside capture windows and reports stopped
    if (with_hold) begin
      for (int at = stop_start + 16; at < stop_end; at++) begin
        checks++;
        if (shift_at[at]) fail($sformatf("%s: shift pulse at %0d during hold", name, at));
        if (trace_stopped[at]) saw_stopped = 1'b1;
      end
      checks++;
      if (!saw_stopped) fail($sformatf("%s: stopped never reported", name));
    end
  endtask

  // Stop in mid-run: no window may open at the port after the stop, and a
  // window open when it comes runs whole to its edge
  task automatic run_stop_case(input string name, input int stop_after);
    int stop_cycle;
    int ratio;
    bit whole;
    restart(2, 7);
    repeat (stop_after) @(negedge clk);
    stop = 1'b1;
    stop_cycle = cycle;
    repeat (24) @(negedge clk);
    checks++;
    if (!idle) fail($sformatf("%s: not idle 24 cycles after the stop", name));
    run  = 1'b0;
    stop = 1'b0;
    repeat (8) @(negedge clk);
    for (int at = stop_cycle + 1; at < cycle; at++) begin
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        ratio = ratio_of(domain);
        checks++;
        if (trace_cg[at][domain] && (!trace_cg[at-1][domain] || is_edge(at - 1, ratio))) begin
          fail($sformatf(
               "%s: domain %0d window opens in cycle %0d after the stop in cycle %0d",
               name,
               domain,
               at,
               stop_cycle
               ));
        end
        if (trace_cg[at-1][domain] && !trace_cg[at][domain] && !is_edge(at - 1, ratio)) begin
          fail($sformatf(
               "%s: domain %0d window cut in cycle %0d after the stop in cycle %0d",
               name,
               domain,
               at,
               stop_cycle
               ));
        end
      end
    end
    whole = 1'b1;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      whole = whole && (trace_cg[cycle-1][domain] == 1'b0);
    end
    checks++;
    if (!whole) fail($sformatf("%s: cg_en still high after the stop", name));
  endtask

  task automatic set_domains(input int ratio_code, input int pulses, input bit default_stagger);
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      cfg_ratio[domain]   = 2'(ratio_code);
      cfg_pulses[domain]  = 3'(pulses);
      cfg_stagger[domain] = default_stagger ? 4'(domain) : 4'($urandom_range(15));
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    worst_overhead = 0;
    cycle = 0;
    rst_n = 1'b0;
    phase_ref = 1'b0;
    cfg_ate = 1'b0;
    cfg_ate_init_cycles = '0;
    cfg_se_depth = '0;
    run = 1'b0;
    stop = 1'b0;
    hold = 1'b0;
    cmd_valid = 1'b0;
    cmd_flush = 1'b0;
    cmd_reseed = 1'b0;
    cmd_interval = '0;
    cmd_pattern = '0;
    cmd_sig_end = 1'b0;
    cmd_pass_start = 1'b0;
    cmd_tp_en = '0;
    total_commands = 0;
    pushed = 0;
    patterns_per_interval = 1;

    // Overhead target configuration at every scan-enable depth, with the
    // scan_en checks made at the scan cells
    cfg_divider_m1 = 3'd1;
    cfg_dead_pre = 4'd1;
    cfg_dead_post = 4'd1;
    cfg_chain_len_m1 = LEN_W'(15);
    set_domains(0, 2, 1'b1);
    for (int depth = 0; depth <= SE_DEPTH_MAX; depth++) begin
      cfg_se_depth = SE_DEPTH_W'(depth);
      run_case($sformatf("target depth %0d", depth), 6, 3, 1'b0);
      $display("clk_ctrl: depth %0d target overhead %0d cycles (limit %0d, timing rules %0d)",
               depth, measured_overhead, OVERHEAD_TARGET, worst_overhead);
      if (measured_overhead > OVERHEAD_TARGET || measured_overhead != worst_overhead) begin
        fail($sformatf("target overhead at depth %0d", depth));
      end
    end

    // Ratioed domains with random pulses, stagger and dead time
    for (int trial = 0; trial < 12; trial++) begin
      int ratio_top;
      ratio_top = $urandom_range(2);
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        cfg_ratio[domain]   = 2'($urandom_range(ratio_top));
        cfg_pulses[domain]  = 3'($urandom_range(4));
        cfg_stagger[domain] = 4'($urandom_range(15));
      end
      cfg_ratio[0] = 2'(ratio_top);
      cfg_divider_m1 = 3'((1 << ratio_top) * (1 + $urandom_range((8 >> ratio_top) - 1)) - 1);
      cfg_dead_pre = 4'($urandom_range(15));
      cfg_dead_post = 4'($urandom_range(15));
      cfg_chain_len_m1 = LEN_W'($urandom_range(6));
      cfg_se_depth = SE_DEPTH_W'($urandom_range(SE_DEPTH_MAX));
      run_case($sformatf("random%0d depth %0d", trial, cfg_se_depth), 6, 2, 1'b0);
    end

    // Shortest patterns: divider 1, no dead time, no capture pulses, and the
    // deepest pipeline
    cfg_se_depth = SE_DEPTH_W'(SE_DEPTH_MAX);
    cfg_divider_m1 = 3'd0;
    cfg_dead_pre = 4'd0;
    cfg_dead_post = 4'd0;
    cfg_chain_len_m1 = LEN_W'(0);
    set_domains(0, 0, 1'b1);
    run_case("shortest", 8, 8, 1'b0);

    // Hold in mid-run
    cfg_se_depth = SE_DEPTH_W'(2);
    cfg_divider_m1 = 3'd3;
    cfg_dead_pre = 4'd2;
    cfg_dead_post = 4'd1;
    cfg_chain_len_m1 = LEN_W'(9);
    set_domains(1, 2, 1'b0);
    cfg_ratio[0] = RATIO_4;
    run_case("hold", 6, 2, 1'b1);

    // Stop at every offset of a pattern with ratioed domains
    cfg_divider_m1 = 3'd3;
    cfg_dead_pre = 4'd1;
    cfg_dead_post = 4'd1;
    cfg_chain_len_m1 = LEN_W'(2);
    set_domains(1, 2, 1'b1);
    cfg_ratio[0] = RATIO_4;
    cfg_ratio[NUM_DOMAINS-1] = RATIO_1;
    for (int offset = 20; offset < 60; offset++) begin
      run_stop_case($sformatf("stop%0d", offset), offset);
    end

    $display("clk_ctrl: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) begin
      $display("PASS blh_clk_ctrl_tb");
      $finish;
    end else begin
      $display("FAIL blh_clk_ctrl_tb");
      $fatal(1);
    end
  end

endmodule
