// Slice functional cover points

module blh_slice_cov
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input blh_slice_ctrl_t                   ctrl,
    input blh_run_cfg_t                      run_cfg,
    input logic                              run_start,
    input blh_slice_done_t                   run_done,
    input logic            [            3:0] seq_state,
    input logic            [            2:0] clk_state,
    input logic            [            3:0] pat_state,
    input logic            [NUM_DOMAINS-1:0] capture_pulse,
    input logic                              prpg_step,
    input logic                              prpg_reseed,
    input logic                              prpg_weight_en,
    input logic            [            3:0] prpg_threshold,
    input logic                              decomp_active,
    input logic                              decomp_push_ready,
    input logic                              decomp_pop_valid
);

  localparam logic [2:0] CLK_CAPTURE = 3'd4;
  localparam logic [3:0] PAT_RERUN = 4'd5;

  logic abort_q;
  logic abort_new;
  logic launched_q;
  logic bist_q;

  // Mark the first cycle of each abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= ctrl.abort_run || ctrl.abort_budget;
    end
  end

  assign abort_new = (ctrl.abort_run || ctrl.abort_budget) && !abort_q;

  // Track a capture window that has issued its first pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (clk_state != CLK_CAPTURE) begin
      launched_q <= 1'b0;
    end else if (capture_pulse != '0) begin
      launched_q <= 1'b1;
    end
  end

  // Remember the mode of the current run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_q <= 1'b0;
    end else if (run_start) begin
      bist_q <= !run_cfg.mode;
    end
  end

  // Sample each abort against the sequencer and clock-controller states, and
  // the settings of each run that starts
  always @(posedge clk) begin
    if (rst_n && abort_new) blh_cov_pkg::collector.abort_cg.sample(seq_state, clk_state);
    if (rst_n && run_start) begin
      blh_cov_pkg::collector.start_cg.sample(run_cfg.divider_m1, run_cfg.dead_pre,
                                             run_cfg.dead_post, 2'(run_cfg.se_depth));
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        blh_cov_pkg::collector.domain_cg.sample(run_cfg.pulses[domain], run_cfg.ratio[domain]);
      end
    end
  end

  cover_abort_launch_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_new && clk_state == CLK_CAPTURE && launched_q);

  cover_abort_rerun :
  cover property (@(posedge clk) disable iff (!rst_n) abort_new && pat_state == PAT_RERUN);

  // Weighting and hold fill in BIST shifts
  cover_weight_on :
  cover property (@(posedge clk) disable iff (!rst_n) bist_q && prpg_step && prpg_weight_en);
  cover_weight_off :
  cover property (@(posedge clk) disable iff (!rst_n) bist_q && prpg_step && !prpg_weight_en);
  cover_hold_fill_on :
  cover property (@(posedge clk) disable iff (!rst_n) bist_q && prpg_step && prpg_threshold != '0);
  cover_hold_fill_off :
  cover property (@(posedge clk) disable iff (!rst_n) bist_q && prpg_step && prpg_threshold == '0);

  // Budget hold on a reseed boundary
  cover_hold_reseed :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl.hold && prpg_reseed);

  // ATE group counts and the decompressor input FIFO
  cover_ate_one_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_start && run_cfg.mode && run_cfg.ate_group_count_log2 == 2'd0);

  if (NUM_GROUPS >= 4) begin : g_ate_groups
    cover_ate_two_groups :
    cover property (@(posedge clk) disable iff (!rst_n)
        run_start && run_cfg.mode && run_cfg.ate_group_count_log2 == 2'd1);
    cover_ate_four_groups :
    cover property (@(posedge clk) disable iff (!rst_n)
        run_start && run_cfg.mode && run_cfg.ate_group_count_log2 == 2'd2);
  end

  cover_ate_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) decomp_active && !decomp_push_ready);
  cover_ate_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) decomp_active && !decomp_pop_valid);

  // Rerun that ended at its time limit
  cover_rerun_limit :
  cover property (@(posedge clk) disable iff (!rst_n) run_done.valid && run_done.diag_overflow);

endmodule
