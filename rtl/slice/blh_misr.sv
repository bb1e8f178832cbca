// MISR and signature check

module blh_misr
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         seq_misr_active,
    input  blh_comp_lanes_t              comp_misr_lanes_q1,
    input  logic            [MISR_W-1:0] seq_misr_golden,
    output logic                         misr_seq_result_valid,
    output blh_sig_result_t              misr_seq_result,
    output logic                         misr_seq_golden_take
);

  localparam int unsigned LANE_SPACING = MISR_W / NUM_CHANNELS;

  logic [MISR_W-1:0] misr_q2;
  logic [MISR_W-1:0] lane_vector;
  logic [MISR_W-1:0] misr_next;
  logic update;
  logic [MISR_W-1:0] signature_q2;
  logic signature_valid_q2;
  logic signature_rerun_q2;
  logic [INTERVAL_W-1:0] signature_interval_q2;
  logic [PATTERN_W-1:0] signature_pattern_q2;
  logic result_valid_q3;
  logic result_rerun_q3;
  logic result_mismatch_q3;
  logic [INTERVAL_W-1:0] result_interval_q3;
  logic [PATTERN_W-1:0] result_pattern_q3;
  logic [MISR_W-1:0] result_signature_q3;
  logic [MISR_W-1:0] result_expected_q3;

  // Spread the lanes over the register
  always_comb begin
    lane_vector = '0;
    for (int unsigned lane = 0; lane < NUM_CHANNELS; lane++) begin
      lane_vector[lane*LANE_SPACING] = comp_misr_lanes_q1.lanes[lane];
    end
  end

  assign misr_next = {misr_q2[MISR_W-2:0], 1'b0} ^ (misr_q2[MISR_W-1] ? MISR_POLY : '0)
      ^ lane_vector;
  assign update = comp_misr_lanes_q1.valid && comp_misr_lanes_q1.misr_en;

  // Stage 2: update, and start from 0 after every signature end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_q2 <= '0;
    end else if (!seq_misr_active) begin
      misr_q2 <= '0;
    end else if (update) begin
      misr_q2 <= comp_misr_lanes_q1.sig_end ? '0 : misr_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signature_valid_q2 <= 1'b0;
      signature_rerun_q2 <= 1'b0;
      signature_interval_q2 <= '0;
      signature_pattern_q2 <= '0;
    end else begin
      signature_valid_q2 <= update && comp_misr_lanes_q1.sig_end && seq_misr_active;
      signature_rerun_q2 <= comp_misr_lanes_q1.rerun;
      signature_interval_q2 <= comp_misr_lanes_q1.interval;
      signature_pattern_q2 <= comp_misr_lanes_q1.pattern;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signature_q2 <= '0;
    end else if (update && comp_misr_lanes_q1.sig_end) begin
      signature_q2 <= misr_next;
    end
  end

  // Stage 3: golden compare, taking the golden signature off the queue in
  // the same cycle so that signatures may end in consecutive cycles
  assign misr_seq_golden_take = signature_valid_q2 && !signature_rerun_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q3 <= 1'b0;
      result_rerun_q3 <= 1'b0;
      result_mismatch_q3 <= 1'b0;
      result_interval_q3 <= '0;
      result_pattern_q3 <= '0;
      result_signature_q3 <= '0;
      result_expected_q3 <= '0;
    end else begin
      result_valid_q3 <= signature_valid_q2;
      if (signature_valid_q2) begin
        result_rerun_q3 <= signature_rerun_q2;
        result_mismatch_q3 <= (signature_q2 != seq_misr_golden);
        result_interval_q3 <= signature_interval_q2;
        result_pattern_q3 <= signature_pattern_q2;
        result_signature_q3 <= signature_q2;
        result_expected_q3 <= seq_misr_golden;
      end
    end
  end

  assign misr_seq_result_valid = result_valid_q3;
  assign misr_seq_result = '{
          rerun: result_rerun_q3,
          mismatch: result_mismatch_q3,
          interval: result_interval_q3,
          pattern: result_pattern_q3,
          signature: result_signature_q3,
          expected: result_expected_q3
      };

endmodule
