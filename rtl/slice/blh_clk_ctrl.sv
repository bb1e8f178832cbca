// At-speed clock controller

module blh_clk_ctrl
  import blh_build_pkg::*;
  import blh_pkg::*;
#(
    // Cycles the phase reference has travelled from the clock generator
    parameter int unsigned REF_LATENCY = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        phase_ref,
    input  logic                                        cfg_ate,
    input  logic                [             2:0]      cfg_divider_m1,
    input  logic                [ NUM_DOMAINS-1:0][1:0] cfg_ratio,
    input  logic                [ NUM_DOMAINS-1:0][3:0] cfg_stagger,
    input  logic                [ NUM_DOMAINS-1:0][2:0] cfg_pulses,
    input  logic                [             3:0]      cfg_dead_pre,
    input  logic                [             3:0]      cfg_dead_post,
    input  logic                [  SE_DEPTH_W-1:0]      cfg_se_depth,
    input  logic                [       LEN_W-1:0]      cfg_chain_len_m1,
    input  logic                [             3:0]      cfg_ate_init_cycles,
    input  blh_clk_run_ctrl_t                           seq_clk_ctrl,
    input  blh_pat_cmd_msg_t                            seq_clk_cmd,
    output logic                                        clk_seq_cmd_ready,
    input  logic                                        decomp_clk_in_valid,
    input  logic                [NUM_CHANNELS-1:0]      decomp_clk_in_data,
    output logic                                        clk_decomp_in_pop,
    input  logic                                        decomp_clk_mask_ready,
    output logic                                        clk_decomp_mask_claim,
    input  logic                                        decomp_clk_out_room,
    output logic                                        clk_decomp_out_take,
    output logic                [             2:0]      clk_decomp_out_cancel,
    output logic                                        clk_prpg_step,
    output logic                                        clk_prpg_flush,
    output logic                                        clk_prpg_clear,
    output logic                                        clk_prpg_reseed,
    output logic                [      PRPG_W-1:0]      clk_prpg_seed,
    output logic                [             3:0]      clk_prpg_threshold,
    output logic                                        clk_prpg_weight_en,
    output logic                [NUM_CHANNELS-1:0]      clk_prpg_inject,
    output blh_comp_strobe_t                            clk_comp_strobe,
    output logic                                        clk_seq_scan_en,
    output logic                [      NUM_TP-1:0]      clk_seq_tp_en,
    output logic                [ NUM_DOMAINS-1:0]      clk_seq_cg_en,
    output blh_clk_run_status_t                         clk_seq_status
);

  // Events are decided LEAD cycles ahead of the partition port. The step
  // pipeline, the enable pipelines and the sample strobe tap the event
  // pipeline at the depth that lines each of them up with the port.
  localparam int unsigned LEAD = 6;
  localparam int unsigned STEP_DELAY = 3;
  localparam int unsigned CTRL_DELAY = LEAD - 1;
  localparam int unsigned SAMPLE_DELAY = LEAD;
  localparam int unsigned WINDOW_TAPS = 4;
  localparam int unsigned STEPS_W = LEN_W + 2;
  localparam int unsigned ELAPSED_W = 5;
  localparam int unsigned CANCEL_W = 3;
  localparam logic [1:0] PHASE_AFTER_REF = 2'(1 + REF_LATENCY);

  typedef enum logic [2:0] {
    CLK_OFF = 3'd0,
    CLK_READY = 3'd1,
    CLK_SHIFT = 3'd2,
    CLK_PRE = 3'd3,
    CLK_CAPTURE = 3'd4
  } clk_state_e;

  typedef struct packed {
    logic sig_end;
    logic rerun;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
  } response_t;

  typedef struct packed {
    logic scan_en;
    logic [NUM_TP-1:0] tp_en;
  } ctrl_event_t;

  typedef struct packed {
    logic step;
    logic flush;
    logic clear;
    logic reseed;
    logic [PRPG_W-1:0] seed;
    logic [3:0] threshold;
    logic weight_en;
    logic [NUM_CHANNELS-1:0] inject;
  } step_event_t;

  blh_pat_cmd_t head;
  logic head_valid;
  logic head_pop;
  logic queue_push_ready;
  logic [1:0] queue_count;
  logic unused_signals;

  clk_state_e state_q;
  clk_state_e state_d;
  blh_pat_cmd_t active_q;
  response_t response_q;
  logic response_valid_q;
  logic [3:0] since_q;
  logic [3:0] gap_q;
  logic [STEPS_W-1:0] steps_left_q;
  logic [3:0] fill_left_q;
  logic shift_seen_q;
  logic [3:0] pre_left_q;
  logic [ELAPSED_W-1:0] elapsed_q;
  logic [NUM_DOMAINS-1:0][2:0] remain_q;
  logic [NUM_DOMAINS-1:0][2:0] remain_d;
  logic [NUM_TP-1:0] tp_en_q;
  logic [NUM_TP-1:0] tp_en_now;
  logic [1:0] phase_q;
  logic [1:0] event_phase;

  logic [1:0] ratio_max;
  logic common_edge;
  logic [NUM_DOMAINS-1:0] domain_edge;
  logic any_pulses;
  logic [3:0] divider;

  blh_pat_cmd_t source;
  logic first_step;
  logic [STEPS_W-1:0] steps_total;
  logic [STEPS_W-1:0] steps_left;
  logic [3:0] fill_left;
  logic step_fill;
  logic step_shift;
  logic step_last;
  logic step_first_shift;
  logic response_live;
  logic step_unload;
  logic step_sig_end;
  logic load_sig_end;
  logic time_ok;
  logic ate_ok;
  logic record_ok;
  logic step_fire;
  logic [NUM_DOMAINS-1:0] capture_pulse;
  logic capture_done;

  ctrl_event_t ctrl_event;
  ctrl_event_t ctrl_stage_q[CTRL_DELAY];
  ctrl_event_t ctrl_q;
  ctrl_event_t ctrl_out;
  ctrl_event_t ctrl_sent_q;
  step_event_t step_event;
  step_event_t step_stage_q[STEP_DELAY];
  step_event_t step_q;
  blh_comp_strobe_t sample_event;
  blh_comp_strobe_t sample_stage_q[SAMPLE_DELAY];
  logic [CANCEL_W-1:0] cancel_count;
  logic kill;
  logic [NUM_DOMAINS-1:0] port_edge;
  logic [NUM_DOMAINS-1:0] cg_keep;
  logic [NUM_DOMAINS-1:0] cg_out;
  logic [NUM_DOMAINS-1:0] cg_sent_q;
  logic [WINDOW_TAPS:1][NUM_DOMAINS-1:0] pulse_q;
  logic [NUM_DOMAINS-1:0] pulse_event;
  logic [NUM_DOMAINS-1:0] cg_en_d;
  logic [NUM_DOMAINS-1:0] cg_en_q;
  logic [STEP_DELAY:1] step_busy_q;
  logic [SAMPLE_DELAY:1] sample_busy_q;
  logic [CTRL_DELAY:1] scan_en_busy_q;

  // Command queue
  blh_fifo #(
      .DEPTH (2),
      .data_t(blh_pat_cmd_t)
  ) command_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seq_clk_cmd.valid),
      .push_ready(queue_push_ready),
      .push_data (seq_clk_cmd.cmd),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (queue_count)
  );

  assign clk_seq_cmd_ready = queue_push_ready;
  assign unused_signals = ^{queue_count, source.tp_en};

  // Track the reference phase of the event cycle. The reference arrives
  // REF_LATENCY cycles late, so the counter restarts that far ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_ref ? PHASE_AFTER_REF : phase_q + 2'd1;
    end
  end

  assign event_phase = phase_q + 2'(LEAD % 4);

  always_comb begin
    ratio_max = '0;
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (cfg_ratio[domain] > ratio_max) begin
        ratio_max = cfg_ratio[domain];
      end
      case (cfg_ratio[domain])
        RATIO_1: domain_edge[domain] = 1'b1;
        RATIO_2: domain_edge[domain] = !event_phase[0];
        default: domain_edge[domain] = (event_phase == 2'd0);
      endcase
    end
    case (ratio_max)
      RATIO_1: common_edge = 1'b1;
      RATIO_2: common_edge = !event_phase[0];
      default: common_edge = (event_phase == 2'd0);
    endcase
  end

  assign any_pulses = (cfg_pulses != '0);
  assign divider = {1'b0, cfg_divider_m1} + 4'd1;

  // Describe the next step of the current or the queued command
  assign first_step = (state_q == CLK_READY);
  assign source = first_step ? head : active_q;
  assign steps_total = (cfg_ate && !source.flush)
      ? STEPS_W'(cfg_ate_init_cycles) + STEPS_W'(cfg_chain_len_m1) + 1'b1
      : STEPS_W'(cfg_chain_len_m1) + 1'b1;
  assign steps_left = first_step ? steps_total - 1'b1 : steps_left_q;
  assign fill_left = first_step ? ((cfg_ate && !source.flush) ? cfg_ate_init_cycles : '0)
      : fill_left_q;
  assign step_fill = (fill_left != '0);
  assign step_shift = !step_fill;
  assign step_last = (steps_left == '0);
  assign step_first_shift = step_shift && (first_step || !shift_seen_q);
  assign response_live = response_valid_q && !(first_step && source.pass_start);
  assign step_unload = step_shift && response_live;
  assign step_sig_end = step_unload && step_last && response_q.sig_end && !cfg_ate;
  assign load_sig_end = first_step && response_live && response_q.sig_end && !cfg_ate;

  // Decide whether the step may fire now
  always_comb begin
    time_ok = 1'b0;
    if (!seq_clk_ctrl.stop && seq_clk_ctrl.run) begin
      if (state_q == CLK_READY) begin
        time_ok = head_valid && (since_q >= cfg_dead_post) && common_edge;
      end else if (state_q == CLK_SHIFT) begin
        time_ok = (gap_q >= divider) && common_edge;
      end
    end
  end

  always_comb begin
    ate_ok = 1'b1;
    if (cfg_ate) begin
      if (!source.flush && !decomp_clk_in_valid) begin
        ate_ok = 1'b0;
      end
      if (step_unload && !decomp_clk_out_room) begin
        ate_ok = 1'b0;
      end
      if (first_step && response_live && !decomp_clk_mask_ready) begin
        ate_ok = 1'b0;
      end
    end
  end

  // Start a load that ends a signature only with a record slot reserved for
  // its result, so compares run back to back and no result finds the queue full
  assign record_ok = !(first_step && seq_clk_ctrl.record_block)
      && !(load_sig_end && !seq_clk_ctrl.record_room);
  assign step_fire = time_ok && !seq_clk_ctrl.hold && ate_ok && record_ok;
  assign clk_seq_status.load_ready = first_step && time_ok && !seq_clk_ctrl.hold && ate_ok;
  assign clk_seq_status.sig_reserve = step_fire && load_sig_end;

  assign head_pop = (first_step && step_fire) || (seq_clk_ctrl.stop && head_valid);
  assign clk_decomp_in_pop = step_fire && cfg_ate && !source.flush;
  assign clk_decomp_out_take = step_fire && cfg_ate && step_unload;
  assign clk_decomp_mask_claim = step_fire && cfg_ate && first_step && response_live;

  // Capture trains, each domain from its own stagger and edges
  always_comb begin
    capture_pulse = '0;
    remain_d = remain_q;
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      if ((remain_q[domain] != '0) && (elapsed_q >= ELAPSED_W'(cfg_stagger[domain]))
          && domain_edge[domain]) begin
        capture_pulse[domain] = 1'b1;
        remain_d[domain] = remain_q[domain] - 3'd1;
      end
    end
  end

  assign capture_done = (remain_d == '0);

  // Next state
  always_comb begin
    state_d = state_q;
    if (seq_clk_ctrl.stop || !seq_clk_ctrl.run) begin
      state_d = CLK_OFF;
    end else begin
      case (state_q)
        CLK_OFF: state_d = CLK_READY;
        CLK_READY, CLK_SHIFT: begin
          if (step_fire) begin
            if (!step_last) begin
              state_d = CLK_SHIFT;
            end else if (source.flush) begin
              state_d = CLK_READY;
            end else if (cfg_dead_pre != '0) begin
              state_d = CLK_PRE;
            end else if (any_pulses) begin
              state_d = CLK_CAPTURE;
            end else begin
              state_d = CLK_READY;
            end
          end
        end
        CLK_PRE: begin
          if (pre_left_q == 4'd1) begin
            state_d = any_pulses ? CLK_CAPTURE : CLK_READY;
          end
        end
        CLK_CAPTURE: begin
          if (capture_done) begin
            state_d = CLK_READY;
          end
        end
        default: state_d = CLK_OFF;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CLK_OFF;
    end else begin
      state_q <= state_d;
    end
  end

  // Count dead time, divider gaps and capture progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (state_d == CLK_READY && (state_q != CLK_READY || step_fire)) begin
      since_q <= '0;
    end else if (state_q == CLK_READY && since_q != 4'hF) begin
      since_q <= since_q + 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (step_fire) begin
      gap_q <= 4'd1;
    end else if (gap_q != 4'hF) begin
      gap_q <= gap_q + 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_left_q <= '0;
    end else if (state_d == CLK_PRE && state_q != CLK_PRE) begin
      pre_left_q <= cfg_dead_pre;
    end else if (state_q == CLK_PRE) begin
      pre_left_q <= pre_left_q - 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
      remain_q  <= '0;
    end else if (state_d == CLK_CAPTURE && state_q != CLK_CAPTURE) begin
      elapsed_q <= '0;
      remain_q  <= cfg_pulses;
    end else if (state_q == CLK_CAPTURE) begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      remain_q <= remain_d;
    end
  end

  // Active command and the response held in the chains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      steps_left_q <= '0;
      fill_left_q <= '0;
      shift_seen_q <= 1'b0;
    end else if (step_fire) begin
      if (first_step) begin
        active_q <= head;
      end
      steps_left_q <= steps_left - 1'b1;
      fill_left_q  <= step_fill ? fill_left - 4'd1 : fill_left;
      shift_seen_q <= (!first_step && shift_seen_q) || step_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= '0;
      response_valid_q <= 1'b0;
    end else if (state_q == CLK_OFF) begin
      response_valid_q <= 1'b0;
    end else if (step_fire && step_last) begin
      response_valid_q <= !source.flush;
      response_q <= '{
          sig_end: source.sig_end,
          rerun: source.rerun,
          interval: source.interval,
          pattern: source.pattern
      };
    end else if (step_fire && first_step && source.pass_start) begin
      response_valid_q <= 1'b0;
    end
  end

  // Switch test points as soon as the next command waits, ahead of its load
  assign tp_en_now = (state_q == CLK_READY && head_valid) ? head.tp_en : tp_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_en_q <= '0;
    end else if (state_q == CLK_OFF) begin
      tp_en_q <= '0;
    end else begin
      tp_en_q <= tp_en_now;
    end
  end

  // Events of this cycle
  always_comb begin
    pulse_event = '0;
    if (step_fire && step_shift) begin
      pulse_event = '1;
    end else if (state_q == CLK_CAPTURE && !seq_clk_ctrl.stop && seq_clk_ctrl.run) begin
      pulse_event = capture_pulse;
    end
  end

  assign ctrl_event = '{
          scan_en: (state_q == CLK_READY) || (state_q == CLK_SHIFT),
          tp_en: tp_en_now
      };

  assign step_event = '{
          step: step_fire,
          flush: source.flush,
          clear: cfg_ate && first_step && !source.flush,
          reseed: !cfg_ate && first_step && source.reseed,
          seed: source.seed,
          threshold: source.threshold,
          weight_en: source.weight_en,
          inject: (cfg_ate && !source.flush) ? decomp_clk_in_data : '0
      };

  assign sample_event = '{
          sample : step_fire && step_shift,
          misr_en: step_unload && !cfg_ate,
          sig_end: step_sig_end,
          ate_out: step_unload && cfg_ate,
          first: step_unload && step_first_shift,
          rerun: response_q.rerun,
          interval: response_q.interval,
          pattern: response_q.pattern
      };

  // Stop on an abort or a stop. Events already decided are cancelled, only
  // the enable windows already open at the port run to their edge, and
  // scan_en and tp_en keep the values the port shows.
  assign kill = seq_clk_ctrl.stop;

  // Enable pipeline, the guard register being its last stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CTRL_DELAY; stage++) begin
        ctrl_stage_q[stage] <= '0;
      end
    end else if (kill) begin
      for (int unsigned stage = 0; stage < CTRL_DELAY; stage++) begin
        ctrl_stage_q[stage] <= '0;
      end
    end else begin
      ctrl_stage_q[0] <= ctrl_event;
      for (int unsigned stage = 1; stage < CTRL_DELAY; stage++) begin
        ctrl_stage_q[stage] <= ctrl_stage_q[stage-1];
      end
    end
  end

  // Tap scan_en se_depth stages early, so the partition's own pipeline
  // brings it to the scan cells in step with cg_en
  always_comb begin
    ctrl_q = ctrl_stage_q[CTRL_DELAY-1];
    ctrl_q.scan_en = ctrl_stage_q[CTRL_DELAY-1-int'(cfg_se_depth)].scan_en;
  end

  assign ctrl_out = kill ? ctrl_sent_q : ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_sent_q <= '0;
    end else begin
      ctrl_sent_q <= ctrl_out;
    end
  end

  assign clk_seq_scan_en = ctrl_out.scan_en;
  assign clk_seq_tp_en   = ctrl_out.tp_en;

  // Pulse ends, widened into windows of r cycles before each edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else if (kill) begin
      pulse_q <= '0;
    end else begin
      pulse_q[1] <= pulse_event;
      for (int unsigned tap = 2; tap <= WINDOW_TAPS; tap++) begin
        pulse_q[tap] <= pulse_q[tap-1];
      end
    end
  end

  always_comb begin
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      cg_en_d[domain] = pulse_q[4][domain];
      if (cfg_ratio[domain] != RATIO_1) begin
        cg_en_d[domain] = cg_en_d[domain] | pulse_q[3][domain];
      end
      if (cfg_ratio[domain] != RATIO_1 && cfg_ratio[domain] != RATIO_2) begin
        cg_en_d[domain] = cg_en_d[domain] | pulse_q[2][domain] | pulse_q[1][domain];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_en_q <= '0;
    end else if (kill) begin
      cg_en_q <= '0;
    end else begin
      cg_en_q <= cg_en_d;
    end
  end

  // Keep a window open at the port until the edge that ends it
  always_comb begin
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      case (cfg_ratio[domain])
        RATIO_1: port_edge[domain] = 1'b1;
        RATIO_2: port_edge[domain] = !phase_q[0];
        default: port_edge[domain] = (phase_q == 2'd0);
      endcase
    end
  end

  assign cg_keep = cg_sent_q & ~port_edge;
  assign cg_out  = kill ? cg_keep : cg_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_sent_q <= '0;
    end else begin
      cg_sent_q <= cg_out;
    end
  end

  assign clk_seq_cg_en = cg_out;

  // Step strobes to the pattern generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STEP_DELAY; stage++) begin
        step_stage_q[stage] <= '0;
      end
    end else if (kill) begin
      for (int unsigned stage = 0; stage < STEP_DELAY; stage++) begin
        step_stage_q[stage] <= '0;
      end
    end else begin
      step_stage_q[0] <= step_event;
      for (int unsigned stage = 1; stage < STEP_DELAY; stage++) begin
        step_stage_q[stage] <= step_stage_q[stage-1];
      end
    end
  end

  assign step_q = step_stage_q[STEP_DELAY-1];
  assign clk_prpg_step = step_q.step;
  assign clk_prpg_flush = step_q.flush;
  assign clk_prpg_clear = step_q.clear;
  assign clk_prpg_reseed = step_q.reseed;
  assign clk_prpg_seed = step_q.seed;
  assign clk_prpg_threshold = step_q.threshold;
  assign clk_prpg_weight_en = step_q.weight_en;
  assign clk_prpg_inject = step_q.inject;

  // Sample strobes with the tag of the response being unloaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < SAMPLE_DELAY; stage++) begin
        sample_stage_q[stage] <= '0;
      end
    end else if (kill) begin
      for (int unsigned stage = 0; stage < SAMPLE_DELAY; stage++) begin
        sample_stage_q[stage] <= '0;
      end
    end else begin
      sample_stage_q[0] <= sample_event;
      for (int unsigned stage = 1; stage < SAMPLE_DELAY; stage++) begin
        sample_stage_q[stage] <= sample_stage_q[stage-1];
      end
    end
  end

  assign clk_comp_strobe = sample_stage_q[SAMPLE_DELAY-1];

  // Give back the output room of ATE words cancelled in the pipeline
  always_comb begin
    cancel_count = '0;
    if (kill) begin
      for (int unsigned stage = 0; stage < SAMPLE_DELAY - 1; stage++) begin
        cancel_count = cancel_count
            + CANCEL_W'(sample_stage_q[stage].sample && sample_stage_q[stage].ate_out);
      end
    end
  end

  assign clk_decomp_out_cancel = cancel_count;

  // Occupancy of the pipelines for the status outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_busy_q <= '0;
      sample_busy_q <= '0;
      scan_en_busy_q <= '0;
    end else if (kill) begin
      step_busy_q <= '0;
      sample_busy_q <= '0;
      scan_en_busy_q <= '0;
    end else begin
      step_busy_q <= {step_busy_q[STEP_DELAY-1:1], step_event.step};
      sample_busy_q <= {sample_busy_q[SAMPLE_DELAY-1:1], sample_event.sample};
      scan_en_busy_q <= {scan_en_busy_q[CTRL_DELAY-1:1], ctrl_event.scan_en};
    end
  end

  assign clk_seq_status.idle = (state_q == CLK_OFF) && (scan_en_busy_q == '0) && (pulse_q == '0)
      && (cg_en_q == '0) && (cg_out == '0);

  // Report stopped once no enable is left before the guard register. The
  // slice's output flop delays the report until the guard has passed the
  // last enable of every window.
  assign clk_seq_status.stopped = seq_clk_ctrl.hold && (state_q != CLK_PRE)
      && (state_q != CLK_CAPTURE) && (pulse_q == '0) && (cg_en_q == '0);
  assign clk_seq_status.drained = (state_q == CLK_READY) && !head_valid && (step_busy_q == '0)
      && (sample_busy_q == '0);

endmodule
