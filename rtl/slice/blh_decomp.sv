// ATE decompressor input and output flow

module blh_decomp
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             seq_decomp_active,
    input  logic          [             1:0] cfg_ate_count_log2,
    input  logic          [             3:0] cfg_ate_init_cycles,
    input  logic          [       LEN_W-1:0] cfg_chain_len_m1,
    input  blh_ate_beat_t                    down_ate_in,
    input  logic                             down_ate_out_credit,
    output logic                             decomp_up_ate_in_credit,
    output logic                             decomp_clk_in_valid,
    output logic          [NUM_CHANNELS-1:0] decomp_clk_in_data,
    input  logic                             clk_decomp_in_pop,
    output logic                             decomp_clk_mask_ready,
    input  logic                             clk_decomp_mask_claim,
    output logic                             decomp_clk_out_room,
    input  logic                             clk_decomp_out_take,
    input  logic          [             2:0] clk_decomp_out_cancel,
    output logic          [  NUM_CHAINS-1:0] decomp_comp_mask,
    input  logic                             comp_decomp_mask_take
);

  localparam int unsigned COUNT_W = $clog2(ATE_FIFO_DEPTH + 1);
  localparam int unsigned DATA_LEFT_W = LEN_W + 2;
  localparam int unsigned MASK_LEFT_W = $clog2(NUM_CHAINS / 8 + 1);
  localparam int unsigned MASK_JOIN_W = 32;

  typedef enum logic {
    PHASE_DATA = 1'b0,
    PHASE_MASK = 1'b1
  } phase_e;

  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic fifo_pop_ready;
  logic [NUM_CHANNELS-1:0] fifo_pop_data;
  logic [COUNT_W-1:0] fifo_count;
  logic active_q;
  logic run_begin;
  phase_e phase_q;
  logic [DATA_LEFT_W-1:0] data_left_q;
  logic [DATA_LEFT_W-1:0] data_words;
  logic [MASK_LEFT_W-1:0] mask_left_q;
  logic [MASK_LEFT_W-1:0] mask_words;
  logic [NUM_CHAINS-1:0] mask_shift_q;
  logic [NUM_CHAINS+MASK_JOIN_W-1:0] mask_joined;
  logic [NUM_CHAINS+MASK_JOIN_W-1:0] mask_shifted;
  logic mask_full_q;
  logic mask_claimed_q;
  logic mask_pop;
  logic data_pop;
  logic discard_pop;
  logic [COUNT_W-1:0] out_credits_q;
  logic unused_signals;

  // Input word buffer
  blh_fifo #(
      .DEPTH (ATE_FIFO_DEPTH),
      .data_t(logic [NUM_CHANNELS-1:0])
  ) input_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(down_ate_in.valid),
      .push_ready(fifo_push_ready),
      .push_data (down_ate_in.data),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  // Words per pattern for each stream phase
  assign data_words = DATA_LEFT_W'(cfg_ate_init_cycles) + DATA_LEFT_W'(cfg_chain_len_m1) + 1'b1;

  always_comb begin
    case (cfg_ate_count_log2)
      2'd0: mask_words = MASK_LEFT_W'(NUM_CHAINS / 8);
      2'd1: mask_words = MASK_LEFT_W'(NUM_CHAINS / 16);
      default: mask_words = MASK_LEFT_W'(NUM_CHAINS / 32);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= seq_decomp_active;
    end
  end

  assign run_begin = seq_decomp_active && !active_q;

  // Pop control
  assign data_pop = clk_decomp_in_pop;
  assign mask_pop = seq_decomp_active && (phase_q == PHASE_MASK) && fifo_pop_valid && !mask_full_q;
  assign discard_pop = !seq_decomp_active && fifo_pop_valid;
  assign fifo_pop_ready = data_pop || mask_pop || discard_pop;

  // Return each credit in the cycle of its pop. The slice's output flop
  // delays it by a cycle, so a sender that turns a credit round at once
  // still finds the freed entry, and the credit loop stays within the
  // buffer depth.
  assign decomp_up_ate_in_credit = fifo_pop_valid && fifo_pop_ready;
  assign decomp_clk_in_valid = seq_decomp_active && (phase_q == PHASE_DATA) && fifo_pop_valid;
  assign decomp_clk_in_data = fifo_pop_data;

  // Stream phase: data words of a pattern, then the next unload's mask words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_DATA;
      data_left_q <= '0;
      mask_left_q <= '0;
    end else if (run_begin) begin
      phase_q <= PHASE_DATA;
      data_left_q <= data_words;
      mask_left_q <= mask_words;
    end else if (data_pop && (phase_q == PHASE_DATA)) begin
      if (data_left_q == DATA_LEFT_W'(1)) begin
        phase_q <= PHASE_MASK;
        mask_left_q <= mask_words;
      end else begin
        data_left_q <= data_left_q - 1'b1;
      end
    end else if (mask_pop) begin
      if (mask_left_q == MASK_LEFT_W'(1)) begin
        phase_q <= PHASE_DATA;
        data_left_q <= data_words;
      end else begin
        mask_left_q <= mask_left_q - 1'b1;
      end
    end
  end

  // Assemble the mask, first word ending lowest
  assign mask_joined = {MASK_JOIN_W'(fifo_pop_data), mask_shift_q};

  always_comb begin
    case (cfg_ate_count_log2)
      2'd0: mask_shifted = mask_joined >> 8;
      2'd1: mask_shifted = mask_joined >> 16;
      default: mask_shifted = mask_joined >> 32;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_shift_q <= '0;
    end else if (mask_pop) begin
      mask_shift_q <= mask_shifted[NUM_CHAINS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_full_q <= 1'b0;
    end else if (run_begin) begin
      mask_full_q <= 1'b0;
    end else if (mask_pop && (mask_left_q == MASK_LEFT_W'(1))) begin
      mask_full_q <= 1'b1;
    end else if (comp_decomp_mask_take) begin
      mask_full_q <= 1'b0;
    end
  end

  // Hide a full mask once a load has claimed it, because the compactor takes
  // it only at that load's first unload sample. A flush right behind a short
  // load would otherwise claim it again and sample the next mask half built.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_claimed_q <= 1'b0;
    end else if (run_begin) begin
      mask_claimed_q <= 1'b0;
    end else if (clk_decomp_mask_claim) begin
      mask_claimed_q <= 1'b1;
    end else if (comp_decomp_mask_take) begin
      mask_claimed_q <= 1'b0;
    end
  end

  assign decomp_clk_mask_ready = mask_full_q && !mask_claimed_q;
  assign decomp_comp_mask = mask_shift_q;

  // Output room, one credit per word the fabric can hold. Words cancelled by
  // an abort before they reached the compactor give their room back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credits_q <= COUNT_W'(ATE_FIFO_DEPTH);
    end else if (down_ate_out_credit || clk_decomp_out_take || (clk_decomp_out_cancel != '0)) begin
      out_credits_q <= out_credits_q + COUNT_W'(down_ate_out_credit)
          + COUNT_W'(clk_decomp_out_cancel) - COUNT_W'(clk_decomp_out_take);
    end
  end

  assign decomp_clk_out_room = (out_credits_q != '0);

  // The fabric sends only with a credit, so the buffer always has room
  assign unused_signals = ^{fifo_push_ready, fifo_count, mask_shifted[NUM_CHAINS+:MASK_JOIN_W]};

endmodule
