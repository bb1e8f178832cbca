// Pattern generator

module blh_prpg
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              seq_prpg_active,
    input  logic                              cfg_ate,
    input  logic [                  1:0]      cfg_ate_count_log2,
    input  logic [NUM_WEIGHT_GROUPS-1:0][3:0] cfg_weight,
    input  logic                              clk_prpg_step,
    input  logic                              clk_prpg_flush,
    input  logic                              clk_prpg_clear,
    input  logic                              clk_prpg_reseed,
    input  logic [           PRPG_W-1:0]      clk_prpg_seed,
    input  logic [                  3:0]      clk_prpg_threshold,
    input  logic                              clk_prpg_weight_en,
    input  logic [     NUM_CHANNELS-1:0]      clk_prpg_inject,
    output logic [       NUM_CHAINS-1:0]      prpg_part_scan_in
);

  logic [PRPG_W-1:0] ring_q;
  logic [PRPG_W-1:0] ring_base;
  logic [PRPG_W-1:0] ring_next;
  logic [PRPG_W-1:0] inject_vector;
  logic [NUM_CHANNELS-1:0] inject_owned;
  logic [PRPG_W-1:0] seed_q;
  logic [3:0] threshold_q;
  logic weight_pending_q;
  logic weight_en_q;
  logic step_q1;
  logic flush_q1;
  logic reseed_q1;
  logic [PRPG_W-1:0] hold_q1;
  logic hold_take;
  logic step_q2;
  logic flush_q2;
  logic [NUM_CHAINS-1:0] phase_bits;
  logic [NUM_CHAINS-1:0] weighted_bits;
  logic [NUM_CHAINS-1:0] scan_in_q2;

  // Mask the injection word to the owned width
  always_comb begin
    inject_owned = '0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel < (8 << cfg_ate_count_log2)) begin
        inject_owned[channel] = clk_prpg_inject[channel];
      end
    end
  end

  // Place channel bits on their injector positions
  always_comb begin
    inject_vector = '0;
    if (cfg_ate) begin
      for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
        inject_vector[injector_position(channel)] = inject_vector[injector_position(channel)] ^
            inject_owned[channel];
      end
    end
  end

  // Stage 0: ring generator step, reseed or clear folded into the same step
  always_comb begin
    ring_base = ring_q;
    if (clk_prpg_clear) begin
      ring_base = '0;
    end else if (clk_prpg_reseed) begin
      ring_base = clk_prpg_seed;
    end
    ring_next = ring_step(ring_base) ^ inject_vector;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else if (clk_prpg_step && !clk_prpg_flush) begin
      ring_q <= ring_next;
    end
  end

  // Interval settings, each switched at the stage that first uses it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= '0;
      threshold_q <= '0;
      weight_pending_q <= 1'b0;
    end else if (clk_prpg_step && clk_prpg_reseed) begin
      seed_q <= clk_prpg_seed;
      threshold_q <= clk_prpg_threshold;
      weight_pending_q <= clk_prpg_weight_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q1   <= 1'b0;
      flush_q1  <= 1'b0;
      reseed_q1 <= 1'b0;
    end else begin
      step_q1   <= clk_prpg_step;
      flush_q1  <= clk_prpg_flush;
      reseed_q1 <= clk_prpg_step && clk_prpg_reseed;
    end
  end

  // Stage 1: hold register takes the ring only above the threshold
  assign hold_take = cfg_ate || (threshold_q == '0) || (ring_q[3:0] >= threshold_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q1 <= '0;
    end else if (step_q1 && !flush_q1) begin
      if (hold_take) begin
        hold_q1 <= ring_q;
      end else if (reseed_q1) begin
        hold_q1 <= seed_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_en_q <= 1'b0;
    end else if (reseed_q1) begin
      weight_en_q <= weight_pending_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q2  <= 1'b0;
      flush_q2 <= 1'b0;
    end else begin
      step_q2  <= step_q1;
      flush_q2 <= flush_q1;
    end
  end

  // Stage 2: phase shifter and weighting
  always_comb begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      phase_bits[chain] = hold_q1[phase_tap(chain, 0)] ^ hold_q1[phase_tap(chain, 1)] ^
          hold_q1[phase_tap(chain, 2)];
    end
  end

  always_comb begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      logic bit0;
      logic bit1;
      logic bit2;
      bit0 = phase_bits[chain];
      bit1 = phase_bits[(chain+1)%NUM_CHAINS];
      bit2 = phase_bits[(chain+2)%NUM_CHAINS];
      weighted_bits[chain] = bit0;
      if (weight_en_q && !cfg_ate) begin
        case (cfg_weight[chain/8])
          WEIGHT_QUARTER: weighted_bits[chain] = bit0 & bit1;
          WEIGHT_THREE_QUARTERS: weighted_bits[chain] = bit0 | bit1;
          WEIGHT_EIGHTH: weighted_bits[chain] = bit0 & bit1 & bit2;
          WEIGHT_SEVEN_EIGHTHS: weighted_bits[chain] = bit0 | bit1 | bit2;
          default: weighted_bits[chain] = bit0;
        endcase
      end
    end
  end

  // Drive zeros outside scan and during the flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_in_q2 <= '0;
    end else if (!seq_prpg_active) begin
      scan_in_q2 <= '0;
    end else if (step_q2) begin
      scan_in_q2 <= flush_q2 ? '0 : weighted_bits;
    end
  end

  assign prpg_part_scan_in = scan_in_q2;

endmodule
