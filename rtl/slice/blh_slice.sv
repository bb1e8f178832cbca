// Partition slice

module blh_slice
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              por_n,
    input  logic            [     PART_W-1:0] top_slice_part_index,
    input  logic                              reset_slice_guard_freeze,
    input  logic                              fabric_slice_phase_ref,
    input  blh_snap_word_t                    fabric_slice_snap_word,
    input  blh_glb_cfg_t                      fabric_slice_glb_cfg,
    input  blh_slice_down_t                   fabric_slice_down,
    output blh_slice_up_t                     slice_fabric_up,
    output logic            [ NUM_CHAINS-1:0] part_scan_in,
    input  logic            [ NUM_CHAINS-1:0] part_scan_out,
    output logic                              part_scan_en,
    output logic            [     NUM_TP-1:0] part_tp_en,
    output logic            [NUM_DOMAINS-1:0] part_cg_en,
    output logic                              part_clamp,
    output logic                              part_reset_req,
    input  logic                              part_reset_done,
    output logic                              part_quiesce_req,
    input  logic                              part_quiesce_ack
);

  logic slice_por_n;
  logic slice_rst_n;
  logic guard_freeze_q;
  logic phase_ref_q;
  blh_snap_word_t snap_word_q;
  blh_glb_cfg_t glb_cfg_q;
  blh_slice_down_t down_q;
  blh_slice_up_t up_d;

  logic [RUN_CFG_W-1:0] run_bits_q;
  logic run_write;
  blh_run_cfg_t run_cfg;

  blh_guard_state_t guard_seq_state;
  blh_part_ctrl_t seq_guard_ctrl;
  blh_guard_flags_t seq_guard_flags;
  blh_slice_done_t seq_guard_end;
  logic seq_guard_end_sent;
  blh_slice_done_t guard_seq_end;
  blh_seq_status_t seq_status;
  blh_part_ctrl_t part_ctrl;
  blh_part_ctrl_t scan_seq_ctrl;
  logic seq_scan_start;
  logic seq_scan_abort;
  logic scan_seq_idle;
  blh_slice_done_t scan_seq_done;

  logic pat_status_stopped;
  logic pat_status_rerun_req;
  logic pat_status_rerun_active;
  logic pat_status_record_dropped;
  logic pat_status_record_discard;
  logic pat_status_ate_active;
  logic seq_unit_active;
  logic seq_decomp_active;
  blh_clk_run_ctrl_t seq_clk_ctrl;
  blh_pat_cmd_msg_t seq_clk_cmd;
  logic clk_seq_cmd_ready;
  blh_clk_run_status_t clk_seq_status;
  logic clk_seq_scan_en;
  logic [NUM_TP-1:0] clk_seq_tp_en;
  logic [NUM_DOMAINS-1:0] clk_seq_cg_en;

  logic decomp_clk_in_valid;
  logic [NUM_CHANNELS-1:0] decomp_clk_in_data;
  logic clk_decomp_in_pop;
  logic decomp_clk_mask_ready;
  logic clk_decomp_mask_claim;
  logic decomp_clk_out_room;
  logic clk_decomp_out_take;
  logic [2:0] clk_decomp_out_cancel;
  logic decomp_up_ate_in_credit;
  logic [NUM_CHAINS-1:0] decomp_comp_mask;
  logic comp_decomp_mask_take;

  logic clk_prpg_step;
  logic clk_prpg_flush;
  logic clk_prpg_clear;
  logic clk_prpg_reseed;
  logic [PRPG_W-1:0] clk_prpg_seed;
  logic [3:0] clk_prpg_threshold;
  logic clk_prpg_weight_en;
  logic [NUM_CHANNELS-1:0] clk_prpg_inject;
  logic [NUM_CHAINS-1:0] prpg_part_scan_in;

  blh_comp_strobe_t clk_comp_strobe;
  blh_comp_lanes_t comp_misr_lanes_q1;
  blh_ate_beat_t comp_up_ate_out_q2;

  logic misr_seq_result_valid;
  blh_sig_result_t misr_seq_result;
  logic misr_seq_golden_take;
  logic [MISR_W-1:0] seq_misr_golden;

  blh_prefetch_req_t pat_up_prefetch;
  blh_record_msg_t pat_up_record;

  // Synchronize both resets at the slice
  blh_reset_sync u_por_sync (
      .clk        (clk),
      .async_rst_n(por_n),
      .sync_rst_n (slice_por_n)
  );

  blh_reset_sync u_warm_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (slice_rst_n)
  );

  // Register the freeze on power-on reset only, so a warm reset never thaws
  // the guard it is meant to freeze
  always_ff @(posedge clk or negedge slice_por_n) begin
    if (!slice_por_n) begin
      guard_freeze_q <= 1'b1;
    end else begin
      guard_freeze_q <= reset_slice_guard_freeze;
    end
  end

  // Register every other fabric input
  always_ff @(posedge clk or negedge slice_rst_n) begin
    if (!slice_rst_n) begin
      phase_ref_q <= 1'b0;
      snap_word_q <= '0;
      glb_cfg_q   <= '0;
      down_q      <= '0;
    end else begin
      phase_ref_q <= fabric_slice_phase_ref;
      snap_word_q <= fabric_slice_snap_word;
      glb_cfg_q   <= fabric_slice_glb_cfg;
      down_q      <= fabric_slice_down;
    end
  end

  // Run registers, written only by this partition's snapshot
  assign run_write = snap_word_q.valid && (snap_word_q.partition == top_slice_part_index);

  always_ff @(posedge clk or negedge slice_rst_n) begin
    if (!slice_rst_n) begin
      run_bits_q <= '0;
    end else if (run_write) begin
      for (int unsigned bit_index = 0; bit_index < RUN_CFG_W; bit_index++) begin
        if (bit_index / DATA_W == int'(snap_word_q.index)) begin
          run_bits_q[bit_index] <= snap_word_q.data[bit_index%DATA_W];
        end
      end
    end
  end

  assign run_cfg = blh_run_cfg_t'(run_bits_q);

  // Partition sequencer and guard
  blh_part_seq #(
      .REF_LATENCY(FABRIC_ONE_WAY)
  ) part_seq (
      .clk               (clk),
      .rst_n             (slice_rst_n),
      .guard_freeze      (guard_freeze_q),
      .phase_ref         (phase_ref_q),
      .glb_cfg           (glb_cfg_q),
      .run_cfg           (run_cfg),
      .ctrl              (down_q.ctrl),
      .part_reset_done   (part_reset_done),
      .part_quiesce_ack  (part_quiesce_ack),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end),
      .seq_scan_start    (seq_scan_start),
      .seq_scan_abort    (seq_scan_abort),
      .scan_seq_idle     (scan_seq_idle),
      .scan_seq_done     (scan_seq_done),
      .scan_seq_ctrl     (scan_seq_ctrl),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .seq_status        (seq_status)
  );

  blh_part_guard part_guard (
      .clk               (clk),
      .por_n             (slice_por_n),
      .guard_freeze      (guard_freeze_q),
      .seq_guard_ctrl    (seq_guard_ctrl),
      .seq_guard_flags   (seq_guard_flags),
      .seq_guard_end     (seq_guard_end),
      .seq_guard_end_sent(seq_guard_end_sent),
      .part_ctrl         (part_ctrl),
      .guard_seq_state   (guard_seq_state),
      .guard_seq_end     (guard_seq_end)
  );

  // Engine values offered to the sequencer while in test
  assign scan_seq_ctrl = '{
          scan_en: clk_seq_scan_en,
          tp_en: clk_seq_tp_en,
          cg_en: clk_seq_cg_en,
          clamp: 1'b1,
          reset_req: 1'b0,
          quiesce_req: 1'b1
      };

  // Pattern sequencer
  blh_pat_seq pat_seq (
      .clk                      (clk),
      .rst_n                    (slice_rst_n),
      .cfg_part_index           (top_slice_part_index),
      .cfg_ate                  (run_cfg.mode),
      .cfg_diag_en              (run_cfg.diag_en),
      .cfg_diag_first_only      (run_cfg.diag_first_only),
      .cfg_num_intervals_m1     (run_cfg.num_intervals_m1),
      .glb_cfg                  (glb_cfg_q),
      .ctrl                     (down_q.ctrl),
      .down_table_rsp           (down_q.table_rsp),
      .pat_up_prefetch          (pat_up_prefetch),
      .pat_up_record            (pat_up_record),
      .seq_scan_start           (seq_scan_start),
      .seq_scan_abort           (seq_scan_abort),
      .scan_seq_idle            (scan_seq_idle),
      .scan_seq_done            (scan_seq_done),
      .pat_status_stopped       (pat_status_stopped),
      .pat_status_rerun_req     (pat_status_rerun_req),
      .pat_status_rerun_active  (pat_status_rerun_active),
      .pat_status_record_dropped(pat_status_record_dropped),
      .pat_status_record_discard(pat_status_record_discard),
      .pat_status_ate_active    (pat_status_ate_active),
      .seq_unit_active          (seq_unit_active),
      .seq_decomp_active        (seq_decomp_active),
      .seq_clk_ctrl             (seq_clk_ctrl),
      .seq_clk_cmd              (seq_clk_cmd),
      .clk_seq_cmd_ready        (clk_seq_cmd_ready),
      .clk_seq_status           (clk_seq_status),
      .misr_seq_result_valid    (misr_seq_result_valid),
      .misr_seq_result          (misr_seq_result),
      .misr_seq_golden_take     (misr_seq_golden_take),
      .seq_misr_golden          (seq_misr_golden)
  );

  // Clock controller
  blh_clk_ctrl #(
      .REF_LATENCY(FABRIC_ONE_WAY)
  ) clk_ctrl (
      .clk                  (clk),
      .rst_n                (slice_rst_n),
      .phase_ref            (phase_ref_q),
      .cfg_ate              (run_cfg.mode),
      .cfg_divider_m1       (run_cfg.divider_m1),
      .cfg_ratio            (run_cfg.ratio),
      .cfg_stagger          (run_cfg.stagger),
      .cfg_pulses           (run_cfg.pulses),
      .cfg_dead_pre         (run_cfg.dead_pre),
      .cfg_dead_post        (run_cfg.dead_post),
      .cfg_se_depth         (run_cfg.se_depth),
      .cfg_chain_len_m1     (run_cfg.chain_len_m1),
      .cfg_ate_init_cycles  (run_cfg.ate_init_cycles),
      .seq_clk_ctrl         (seq_clk_ctrl),
      .seq_clk_cmd          (seq_clk_cmd),
      .clk_seq_cmd_ready    (clk_seq_cmd_ready),
      .decomp_clk_in_valid  (decomp_clk_in_valid),
      .decomp_clk_in_data   (decomp_clk_in_data),
      .clk_decomp_in_pop    (clk_decomp_in_pop),
      .decomp_clk_mask_ready(decomp_clk_mask_ready),
      .clk_decomp_mask_claim(clk_decomp_mask_claim),
      .decomp_clk_out_room  (decomp_clk_out_room),
      .clk_decomp_out_take  (clk_decomp_out_take),
      .clk_decomp_out_cancel(clk_decomp_out_cancel),
      .clk_prpg_step        (clk_prpg_step),
      .clk_prpg_flush       (clk_prpg_flush),
      .clk_prpg_clear       (clk_prpg_clear),
      .clk_prpg_reseed      (clk_prpg_reseed),
      .clk_prpg_seed        (clk_prpg_seed),
      .clk_prpg_threshold   (clk_prpg_threshold),
      .clk_prpg_weight_en   (clk_prpg_weight_en),
      .clk_prpg_inject      (clk_prpg_inject),
      .clk_comp_strobe      (clk_comp_strobe),
      .clk_seq_scan_en      (clk_seq_scan_en),
      .clk_seq_tp_en        (clk_seq_tp_en),
      .clk_seq_cg_en        (clk_seq_cg_en),
      .clk_seq_status       (clk_seq_status)
  );

  // Pattern generator
  blh_prpg prpg (
      .clk               (clk),
      .rst_n             (slice_rst_n),
      .seq_prpg_active   (seq_unit_active),
      .cfg_ate           (run_cfg.mode),
      .cfg_ate_count_log2(run_cfg.ate_group_count_log2),
      .cfg_weight        (run_cfg.weight),
      .clk_prpg_step     (clk_prpg_step),
      .clk_prpg_flush    (clk_prpg_flush),
      .clk_prpg_clear    (clk_prpg_clear),
      .clk_prpg_reseed   (clk_prpg_reseed),
      .clk_prpg_seed     (clk_prpg_seed),
      .clk_prpg_threshold(clk_prpg_threshold),
      .clk_prpg_weight_en(clk_prpg_weight_en),
      .clk_prpg_inject   (clk_prpg_inject),
      .prpg_part_scan_in (prpg_part_scan_in)
  );

  // Decompressor
  blh_decomp decomp (
      .clk                    (clk),
      .rst_n                  (slice_rst_n),
      .seq_decomp_active      (seq_decomp_active),
      .cfg_ate_count_log2     (run_cfg.ate_group_count_log2),
      .cfg_ate_init_cycles    (run_cfg.ate_init_cycles),
      .cfg_chain_len_m1       (run_cfg.chain_len_m1),
      .down_ate_in            (down_q.ate_in),
      .down_ate_out_credit    (down_q.ate_out_credit),
      .decomp_up_ate_in_credit(decomp_up_ate_in_credit),
      .decomp_clk_in_valid    (decomp_clk_in_valid),
      .decomp_clk_in_data     (decomp_clk_in_data),
      .clk_decomp_in_pop      (clk_decomp_in_pop),
      .decomp_clk_mask_ready  (decomp_clk_mask_ready),
      .clk_decomp_mask_claim  (clk_decomp_mask_claim),
      .decomp_clk_out_room    (decomp_clk_out_room),
      .clk_decomp_out_take    (clk_decomp_out_take),
      .clk_decomp_out_cancel  (clk_decomp_out_cancel),
      .decomp_comp_mask       (decomp_comp_mask),
      .comp_decomp_mask_take  (comp_decomp_mask_take)
  );

  // Compactor
  blh_compactor compactor (
      .clk                  (clk),
      .rst_n                (slice_rst_n),
      .cfg_ate              (run_cfg.mode),
      .cfg_ate_count_log2   (run_cfg.ate_group_count_log2),
      .cfg_chain_mask       (run_cfg.chain_mask),
      .clk_comp_strobe      (clk_comp_strobe),
      .part_scan_out        (part_scan_out),
      .decomp_comp_mask     (decomp_comp_mask),
      .comp_decomp_mask_take(comp_decomp_mask_take),
      .comp_misr_lanes_q1   (comp_misr_lanes_q1),
      .comp_up_ate_out_q2   (comp_up_ate_out_q2)
  );

  // MISR
  blh_misr misr (
      .clk                  (clk),
      .rst_n                (slice_rst_n),
      .seq_misr_active      (seq_unit_active),
      .comp_misr_lanes_q1   (comp_misr_lanes_q1),
      .seq_misr_golden      (seq_misr_golden),
      .misr_seq_result_valid(misr_seq_result_valid),
      .misr_seq_result      (misr_seq_result),
      .misr_seq_golden_take (misr_seq_golden_take)
  );

  // Partition ports
  assign part_scan_in = prpg_part_scan_in;
  assign part_scan_en = part_ctrl.scan_en;
  assign part_tp_en = part_ctrl.tp_en;
  assign part_cg_en = part_ctrl.cg_en;
  assign part_clamp = part_ctrl.clamp;
  assign part_reset_req = part_ctrl.reset_req;
  assign part_quiesce_req = part_ctrl.quiesce_req;

  // Status and messages to the fabric
  assign up_d.status = '{
          busy: seq_status.busy,
          out_of_service: seq_status.out_of_service,
          guarded: seq_status.guarded,
          recovering: seq_status.recovering,
          faulted: seq_status.faulted,
          stopped: pat_status_stopped,
          rerun_req: pat_status_rerun_req,
          rerun_active: pat_status_rerun_active,
          record_dropped: pat_status_record_dropped,
          record_discard: pat_status_record_discard,
          ate_active: pat_status_ate_active,
          ate_group_base: run_cfg.ate_group_base,
          ate_group_count_log2: run_cfg.ate_group_count_log2,
          done: seq_status.done
      };
  assign up_d.prefetch = pat_up_prefetch;
  assign up_d.record = pat_up_record;
  assign up_d.ate_out = comp_up_ate_out_q2;
  assign up_d.ate_in_credit = decomp_up_ate_in_credit;

  // Drive the fabric from the boundary flop, which resets to guarded and
  // recovering like every fabric stage behind it
  always_ff @(posedge clk or negedge slice_rst_n) begin
    if (!slice_rst_n) begin
      slice_fabric_up <= SLICE_UP_RESET;
    end else begin
      slice_fabric_up <= up_d;
    end
  end

endmodule
