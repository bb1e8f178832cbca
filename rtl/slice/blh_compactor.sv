// X-mask and space compactor

module blh_compactor
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cfg_ate,
    input  logic             [           1:0] cfg_ate_count_log2,
    input  logic             [NUM_CHAINS-1:0] cfg_chain_mask,
    input  blh_comp_strobe_t                  clk_comp_strobe,
    input  logic             [NUM_CHAINS-1:0] part_scan_out,
    input  logic             [NUM_CHAINS-1:0] decomp_comp_mask,
    output logic                              comp_decomp_mask_take,
    output blh_comp_lanes_t                   comp_misr_lanes_q1,
    output blh_ate_beat_t                     comp_up_ate_out_q2
);

  localparam int unsigned LANES_PER_CHAIN = 3;

  logic [NUM_CHAINS-1:0] capture_q0;
  logic sample_q0;
  logic misr_en_q0;
  logic sig_end_q0;
  logic ate_out_q0;
  logic first_q0;
  logic rerun_q0;
  logic [INTERVAL_W-1:0] interval_q0;
  logic [PATTERN_W-1:0] pattern_q0;
  logic [NUM_CHAINS-1:0] pattern_mask_q;
  logic [NUM_CHAINS-1:0] active_mask;
  logic [NUM_CHAINS-1:0] kept_bits;
  logic [NUM_CHANNELS-1:0] lanes;
  logic valid_q1;
  logic misr_en_q1;
  logic sig_end_q1;
  logic rerun_q1;
  logic [INTERVAL_W-1:0] interval_q1;
  logic [PATTERN_W-1:0] pattern_q1;
  logic [NUM_CHANNELS-1:0] lanes_q1;
  logic ate_out_q1;
  logic [NUM_CHANNELS-1:0] folded;
  blh_ate_beat_t ate_out_q2;

  // Stage 0: sample scan_out at the shift pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q0 <= 1'b0;
      misr_en_q0 <= 1'b0;
      sig_end_q0 <= 1'b0;
      ate_out_q0 <= 1'b0;
      first_q0 <= 1'b0;
      rerun_q0 <= 1'b0;
      interval_q0 <= '0;
      pattern_q0 <= '0;
    end else begin
      sample_q0 <= clk_comp_strobe.sample;
      misr_en_q0 <= clk_comp_strobe.sample && clk_comp_strobe.misr_en;
      sig_end_q0 <= clk_comp_strobe.sample && clk_comp_strobe.sig_end;
      ate_out_q0 <= clk_comp_strobe.sample && clk_comp_strobe.ate_out;
      first_q0 <= clk_comp_strobe.sample && clk_comp_strobe.first;
      rerun_q0 <= clk_comp_strobe.rerun;
      interval_q0 <= clk_comp_strobe.interval;
      pattern_q0 <= clk_comp_strobe.pattern;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q0 <= '0;
    end else if (clk_comp_strobe.sample) begin
      capture_q0 <= part_scan_out;
    end
  end

  // Take the next pattern mask with the first sample of a real ATE unload
  assign comp_decomp_mask_take = cfg_ate && first_q0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_mask_q <= '0;
    end else if (comp_decomp_mask_take) begin
      pattern_mask_q <= decomp_comp_mask;
    end
  end

  always_comb begin
    active_mask = cfg_chain_mask;
    if (cfg_ate) begin
      active_mask = first_q0 ? decomp_comp_mask : pattern_mask_q;
    end
  end

  // Stage 1: mask and XOR every chain into its three lanes
  assign kept_bits = capture_q0 & ~active_mask;

  always_comb begin
    lanes = '0;
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int unsigned index = 0; index < LANES_PER_CHAIN; index++) begin
        lanes[compactor_lane(chain, index)] = lanes[compactor_lane(chain, index)] ^
            kept_bits[chain];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      misr_en_q1 <= 1'b0;
      sig_end_q1 <= 1'b0;
      rerun_q1 <= 1'b0;
      interval_q1 <= '0;
      pattern_q1 <= '0;
      ate_out_q1 <= 1'b0;
    end else begin
      valid_q1 <= sample_q0;
      misr_en_q1 <= misr_en_q0;
      sig_end_q1 <= sig_end_q0;
      rerun_q1 <= rerun_q0;
      interval_q1 <= interval_q0;
      pattern_q1 <= pattern_q0;
      ate_out_q1 <= ate_out_q0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q1 <= '0;
    end else if (sample_q0) begin
      lanes_q1 <= lanes;
    end
  end

  assign comp_misr_lanes_q1 = '{
          valid: valid_q1,
          misr_en: misr_en_q1,
          sig_end: sig_end_q1,
          rerun: rerun_q1,
          interval: interval_q1,
          pattern: pattern_q1,
          lanes: lanes_q1
      };

  // Stage 2: fold the lanes to the owned width for the ATE output
  always_comb begin
    folded = '0;
    for (int unsigned lane = 0; lane < NUM_CHANNELS; lane++) begin
      case (cfg_ate_count_log2)
        2'd0: folded[lane%8] = folded[lane%8] ^ lanes_q1[lane];
        2'd1: folded[lane%16] = folded[lane%16] ^ lanes_q1[lane];
        default: folded[lane%32] = folded[lane%32] ^ lanes_q1[lane];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ate_out_q2 <= '0;
    end else begin
      ate_out_q2.valid <= ate_out_q1;
      if (ate_out_q1) begin
        ate_out_q2.data <= folded;
      end
    end
  end

  assign comp_up_ate_out_q2 = ate_out_q2;

endmodule
