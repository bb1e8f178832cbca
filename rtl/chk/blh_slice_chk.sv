// Slice checker

module blh_slice_chk
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   guard_freeze,
    input logic                                   phase_ref,
    input logic                                   out_of_service,
    input logic            [ NUM_CHAINS-1:0]      part_scan_in,
    input logic                                   part_scan_en,
    input logic            [     NUM_TP-1:0]      part_tp_en,
    input logic            [NUM_DOMAINS-1:0]      part_cg_en,
    input logic                                   part_clamp,
    input logic                                   part_reset_req,
    input logic            [NUM_DOMAINS-1:0][1:0] cfg_ratio,
    input logic            [      LEN_W-1:0]      cfg_chain_len_m1,
    input logic            [NUM_DOMAINS-1:0]      clk_seq_cg_en,
    input logic                                   clk_seq_scan_en,
    input logic                                   seq_unit_active,
    input logic                                   clk_comp_sample,
    input logic                                   clk_comp_misr_en,
    input blh_slice_up_t                          slice_fabric_up,
    input blh_slice_down_t                        fabric_slice_down,
    input logic                                   decomp_fifo_room,
    input logic                                   mask_take,
    input logic                                   mask_full,
    input logic                                   mask_claimed,
    input logic                                   seq_scan_abort,
    input logic                                   record_load,
    input logic                                   record_push_ready,
    input logic                                   record_discard,
    input logic                                   result_valid,
    input logic                                   record_reserved_any,
    input logic                                   golden_take,
    input logic                                   golden_valid,
    input logic                                   run_write,
    input logic                                   seq_guarded,
    input logic                                   seq_recovering,
    input logic                                   end_valid,
    input logic                                   end_kept
);

  localparam int unsigned SAMPLE_W = LEN_W + 1;
  localparam int unsigned ENGINE_STOP = 8;
  localparam int unsigned STOP_COUNT_W = 4;
  localparam logic [1:0] PHASE_AT_REF = 2'(FABRIC_ONE_WAY);

  logic reset_active;
  logic [1:0] phase_q;
  logic [1:0] phase_now;
  logic [NUM_DOMAINS-1:0] edge_now;
  logic [NUM_DOMAINS-1:0] edge_last_q;
  logic active_q;
  logic [SAMPLE_W-1:0] first_samples_q;
  logic first_unload;
  logic record_credit_q;
  logic prefetch_outstanding_q;
  logic [$clog2(ATE_FIFO_DEPTH+1)-1:0] in_credits_q;
  logic [$clog2(ATE_FIFO_DEPTH+1)-1:0] out_credits_q;
  logic [STOP_COUNT_W-1:0] stop_count_q;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;

  // Reference phase and domain edges of this cycle. The reference reaches
  // the slice logic one way through the fabric after the generator sent it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_now + 2'd1;
    end
  end

  assign phase_now = phase_ref ? PHASE_AT_REF : phase_q;

  always_comb begin
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      case (cfg_ratio[domain])
        RATIO_1: edge_now[domain] = 1'b1;
        RATIO_2: edge_now[domain] = !phase_now[0];
        default: edge_now[domain] = (phase_now == 2'd0);
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_last_q <= '0;
    end else begin
      edge_last_q <= edge_now;
    end
  end

  // Samples of the first unload of a run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      first_samples_q <= '0;
    end else begin
      active_q <= seq_unit_active;
      if (seq_unit_active && !active_q) begin
        first_samples_q <= '0;
      end else if (clk_comp_sample && first_samples_q <= SAMPLE_W'(cfg_chain_len_m1)) begin
        first_samples_q <= first_samples_q + 1'b1;
      end
    end
  end

  assign first_unload = seq_unit_active && (first_samples_q <= SAMPLE_W'(cfg_chain_len_m1));

  // Credits and outstanding requests seen from the slice side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_credit_q <= 1'b1;
      prefetch_outstanding_q <= 1'b0;
      in_credits_q <= '0;
      out_credits_q <= ATE_FIFO_DEPTH[$clog2(ATE_FIFO_DEPTH+1)-1:0];
    end else begin
      if (slice_fabric_up.record.valid) begin
        record_credit_q <= 1'b0;
      end else if (fabric_slice_down.ctrl.record_credit) begin
        record_credit_q <= 1'b1;
      end
      if (slice_fabric_up.prefetch.valid) begin
        prefetch_outstanding_q <= 1'b1;
      end else if (fabric_slice_down.table_rsp.valid) begin
        prefetch_outstanding_q <= 1'b0;
      end
      in_credits_q <= in_credits_q + fabric_slice_down.ate_in.valid - slice_fabric_up.ate_in_credit;
      out_credits_q <= out_credits_q - slice_fabric_up.ate_out.valid
          + fabric_slice_down.ate_out_credit;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // An idle partition sees only mission values
  idle_part_mission :
  assert property (!out_of_service |-> !part_scan_en && part_tp_en == '0 && part_cg_en == '1
                   && !part_clamp && !part_reset_req && part_scan_in == '0);

  // Every enable window of a 1:r domain is whole and ends on its edge
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    cg_window_aligned :
    assert property (out_of_service && !guard_freeze && !part_reset_req && !$past(
        part_reset_req
    ) && !$past(
        guard_freeze
    ) && (part_cg_en[domain] != $past(
        part_cg_en[domain]
    )) |-> edge_last_q[domain]);
  end

  // A frozen out-of-service partition keeps its scan_en, so the pipeline in
  // the partition settles, and takes no domain edge while clamped
  frozen_scan_en_settles :
  assert property (guard_freeze && $past(
      guard_freeze
  ) && out_of_service |-> $stable(
      part_scan_en
  ) && (part_cg_en == '0 || !part_clamp));

  // After an abort in test no enable window opens, so only windows already
  // open at the port complete
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_abort
    abort_no_new_window :
    assert property ($past(
        seq_scan_abort
    ) && !guard_freeze && !$past(
        guard_freeze
    ) && part_cg_en[domain] |-> $past(
        part_cg_en[domain]
    ) && !edge_last_q[domain]);
  end

  // Count the cycles the sequencer has held the engine's abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_count_q <= '0;
    end else if (!seq_scan_abort) begin
      stop_count_q <= '0;
    end else if (stop_count_q != '1) begin
      stop_count_q <= stop_count_q + 1'b1;
    end
  end

  // An aborted engine closes every enable window within ENGINE_STOP cycles
  abort_engine_quiet :
  assert property (seq_scan_abort && int'(stop_count_q) >= int'(ENGINE_STOP)
                   |-> clk_seq_cg_en == '0);

  // No pulse and no scan enable from the engine while unclamped
  unclamped_no_pulse :
  assert property (!part_clamp |-> clk_seq_cg_en == '0 && !clk_seq_scan_en);

  // The first unload of a run never enters a signature
  first_unload_not_counted :
  assert property (clk_comp_sample && first_unload |-> !clk_comp_misr_en);

  // Every signature result has its record slot, and every interval compare
  // its golden signature
  result_has_slot :
  assert property (result_valid && !record_discard |-> record_reserved_any);

  record_never_refused :
  assert property (record_load |-> record_push_ready);

  golden_present :
  assert property (golden_take |-> golden_valid);

  // Records only with the credit, one prefetch outstanding
  record_with_credit :
  assert property (slice_fabric_up.record.valid |-> record_credit_q
                   || fabric_slice_down.ctrl.record_credit);

  prefetch_one_outstanding :
  assert property (slice_fabric_up.prefetch.valid |-> !prefetch_outstanding_q
                   || fabric_slice_down.table_rsp.valid);

  // ATE words within the credits, never into a full buffer
  ate_in_has_room :
  assert property (fabric_slice_down.ate_in.valid |-> decomp_fifo_room);

  // A pattern mask is taken whole, by the load that claimed it
  ate_mask_take_whole :
  assert property (mask_take |-> mask_full && mask_claimed);

  ate_in_within_credits :
  assert property (int'(in_credits_q) <= int'(ATE_FIFO_DEPTH));

  ate_out_within_credits :
  assert property (int'(out_credits_q) <= int'(ATE_FIFO_DEPTH)
                   && !(slice_fabric_up.ate_out.valid && out_credits_q == '0));

  // No snapshot word and no start reach a slice that is guarded or recovering
  no_run_while_recovering :
  assert property (run_write || fabric_slice_down.ctrl.start |-> !seq_guarded && !seq_recovering);

  // A run end that a freeze may have cut goes out again right after the thaw
  end_sent_after_thaw :
  assert property ($fell(guard_freeze) && end_kept |-> ##2 slice_fabric_up.status.done.valid);

  // The guard has let go of the last run end before the next run starts
  end_clear_before_start :
  assert property (fabric_slice_down.ctrl.start |-> !end_valid);

  // Corners worth seeing
  end_kept_seen :
  cover property ($fell(guard_freeze) && end_kept);

  hold_stopped_seen :
  cover property (fabric_slice_down.ctrl.hold && slice_fabric_up.status.stopped);

  rerun_seen :
  cover property (slice_fabric_up.status.rerun_active);

endmodule
