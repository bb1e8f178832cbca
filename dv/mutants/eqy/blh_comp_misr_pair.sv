// Compactor and MISR pair

module blh_comp_misr_pair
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
    input  logic                              seq_misr_active,
    input  logic             [    MISR_W-1:0] seq_misr_golden,
    output logic                              comp_decomp_mask_take,
    output blh_ate_beat_t                     comp_up_ate_out_q2,
    output logic                              misr_seq_result_valid,
    output blh_sig_result_t                   misr_seq_result,
    output logic                              misr_seq_golden_take
);

  blh_comp_lanes_t comp_misr_lanes_q1;

  blh_compactor compactor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_ate              (cfg_ate),
      .cfg_ate_count_log2   (cfg_ate_count_log2),
      .cfg_chain_mask       (cfg_chain_mask),
      .clk_comp_strobe      (clk_comp_strobe),
      .part_scan_out        (part_scan_out),
      .decomp_comp_mask     (decomp_comp_mask),
      .comp_decomp_mask_take(comp_decomp_mask_take),
      .comp_misr_lanes_q1   (comp_misr_lanes_q1),
      .comp_up_ate_out_q2   (comp_up_ate_out_q2)
  );

  blh_misr misr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_misr_active      (seq_misr_active),
      .comp_misr_lanes_q1   (comp_misr_lanes_q1),
      .seq_misr_golden      (seq_misr_golden),
      .misr_seq_result_valid(misr_seq_result_valid),
      .misr_seq_result      (misr_seq_result),
      .misr_seq_golden_take (misr_seq_golden_take)
  );

endmodule
