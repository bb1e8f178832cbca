// Sample partition core

module blh_tb_sample_core
  import blh_tb_sample_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned CHAIN_LEN  = (NUM_CHAINS >= 256) ? 2 : 8
) (
    input  logic                           clk,
    input  logic                           scan_en,
    input  logic          [    NUM_TP-1:0] tp_en,
    input  logic          [NUM_CHAINS-1:0] scan_in,
    output logic          [NUM_CHAINS-1:0] scan_out,
    input  logic                           mission_clear,
    input  logic                           in_valid,
    input  sample_cmd_t                    in_cmd,
    input  logic          [    DATA_W-1:0] in_a,
    input  logic          [    DATA_W-1:0] in_b,
    output logic                           out_valid,
    output logic          [    PROD_W-1:0] out_result,
    output sample_flags_t                  out_flags
);

  // The 16Q15 datapath follows "A Low-Power Reconfigurable Datapath for
  // Advanced Speech Coding Algorithms", sections 4 and 5, at a smaller size.

  localparam int unsigned NUM_CELLS = NUM_CHAINS * CHAIN_LEN;
  localparam int unsigned CMD_W = $bits(sample_cmd_t);

  // Every flop of the datapath, in scan cell order from bit 0
  typedef struct packed {
    logic [NUM_OBS-1:0] obs;
    logic [NUM_CTRL_POINTS-1:0] ctrl_point;
    logic out_valid;
    sample_flags_t out_flags;
    logic [PROD_W-1:0] out_result;
    logic [INDEX_W-1:0] best_index;
    logic [PROD_W-1:0] best;
    logic [NUM_GPR-1:0][DATA_W-1:0] gpr;
    logic [NUM_ACC-1:0][ACC_W-1:0] acc;
    logic exec_valid;
    sample_op_e exec_op;
    logic [REG_IDX_W-1:0] exec_dst;
    logic [REG_IDX_W-1:0] exec_src;
    logic [PROD_W-1:0] exec_term;
    logic exec_term_sat;
    logic [DATA_W-1:0] exec_small;
    logic exec_small_sat;
    logic issue_valid;
    sample_cmd_t issue_cmd;
    logic [DATA_W-1:0] issue_a;
    logic [DATA_W-1:0] issue_b;
  } sample_state_t;

  localparam int unsigned STATE_W = $bits(sample_state_t);

  if (NUM_CELLS < STATE_W) begin : g_too_short
    $error("NUM_CHAINS * CHAIN_LEN is below the datapath flop count");
  end

  sample_state_t state_q;
  sample_state_t state_d;
  logic [NUM_CELLS-1:0] cell_q;
  logic [NUM_CELLS-1:0] cell_d;
  logic [NUM_CELLS-1:0] cell_scan_in;

  // Scan cells

  // Spread the cells round-robin over the chains, position 0 at scan_out
  for (genvar cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin : g_cell
    localparam int unsigned CHAIN = cell_index % NUM_CHAINS;
    localparam int unsigned POSITION = cell_index / NUM_CHAINS;

    if (POSITION == CHAIN_LEN - 1) begin : g_head
      assign cell_scan_in[cell_index] = scan_in[CHAIN];
    end else begin : g_body
      assign cell_scan_in[cell_index] = cell_q[cell_index+NUM_CHAINS];
    end

    blh_tb_scan_cell u_cell (
        .clk    (clk),
        .scan_en(scan_en),
        .scan_in(cell_scan_in[cell_index]),
        .d      (cell_d[cell_index]),
        .q      (cell_q[cell_index])
    );
  end

  assign scan_out = cell_q[NUM_CHAINS-1:0];
  assign state_q = cell_q[STATE_W-1:0];
  assign cell_d[STATE_W-1:0] = state_d;

  // Padding cells toggle, so that launch and capture see a transition
  if (NUM_CELLS > STATE_W) begin : g_padding
    assign cell_d[NUM_CELLS-1:STATE_W] = ~cell_q[NUM_CELLS-1:STATE_W];
  end

  // Issue stage

  logic issue_hold;

  assign issue_hold = tp_en[TP_ISSUE_HOLD];

  // Control point: keep the issue stage valid and scramble the command and
  // operands between launch and capture, because the fenced inputs are all 0
  // during test and would otherwise leave nothing to launch
  always_comb begin
    state_d.issue_valid = !mission_clear && (in_valid || (issue_hold && state_q.issue_valid));
    state_d.issue_cmd = state_q.issue_cmd;
    state_d.issue_a = state_q.issue_a;
    state_d.issue_b = state_q.issue_b;
    if (in_valid) begin
      state_d.issue_cmd = in_cmd;
      state_d.issue_a   = in_a;
      state_d.issue_b   = in_b;
    end else if (issue_hold) begin
      state_d.issue_cmd = {state_q.issue_cmd[CMD_W-2:0], state_q.issue_cmd[CMD_W-1]}
          ^ {state_q.issue_a[CMD_W-DATA_W-1:0], state_q.issue_b};
      state_d.issue_a = {state_q.issue_a[DATA_W-2:0], state_q.issue_a[DATA_W-1]} ^ state_q.issue_b;
      state_d.issue_b = state_q.issue_a;
    end
  end

  // Execute stage: operand selection, multiplier, square unit, shifter

  sample_cmd_t issue_cmd;
  logic [NUM_SEL-1:0][DATA_W-1:0] operand_source;
  logic [DATA_W-1:0] operand_x;
  logic [DATA_W-1:0] operand_y;
  logic [PROD_W-1:0] mult_product;
  logic [PROD_W-1:0] square_value;
  logic mult_overflow;
  logic mult_sat;
  logic [PROD_W-1:0] mult_lmult;
  logic square_overflow;
  logic square_sat;
  logic [PROD_W-1:0] square_lmult;
  logic [PROD_W-1:0] shift_term;
  logic [DATA_W:0] alu_sum;
  logic alu_overflow;
  logic [DATA_W-1:0] alu_value;

  assign issue_cmd = state_q.issue_cmd;

  // Select one operand per configuration field
  always_comb begin
    operand_source[SEL_A] = state_q.issue_a;
    operand_source[SEL_B] = state_q.issue_b;
    operand_source[SEL_GPR0] = state_q.gpr[0];
    operand_source[SEL_GPR1] = state_q.gpr[1];
    operand_source[SEL_GPR2] = state_q.gpr[2];
    operand_source[SEL_BEST] = state_q.best[PROD_W-1:DATA_W];
    operand_source[SEL_MIN] = {1'b1, {(DATA_W - 1) {1'b0}}};
    operand_source[SEL_MAX] = {1'b0, {(DATA_W - 1) {1'b1}}};
  end

  assign operand_x = operand_source[issue_cmd.x_sel];
  assign operand_y = operand_source[issue_cmd.y_sel];

  blh_tb_sample_booth u_booth (
      .multiplicand(operand_x),
      .multiplier  (operand_y),
      .product     (mult_product)
  );

  blh_tb_sample_square u_square (
      .operand(operand_x),
      .square (square_value)
  );

  // Double the product; only 8000h times 8000h overflows. Control points
  // force the saturation select, which random operands never reach.
  assign mult_overflow = mult_product[PROD_W-1] ^ mult_product[PROD_W-2];
  assign mult_sat = mult_overflow || (tp_en[TP_MULT_SAT] && state_q.ctrl_point[0]);
  assign mult_lmult = mult_sat ? (mult_product[PROD_W-1] ? {1'b1, {(PROD_W - 1) {1'b0}}}
                                                         : {1'b0, {(PROD_W - 1) {1'b1}}})
                               : {mult_product[PROD_W-2:0], 1'b0};

  assign square_overflow = square_value[PROD_W-2];
  assign square_sat = square_overflow || (tp_en[TP_MULT_SAT] && state_q.ctrl_point[1]);
  assign square_lmult = square_sat ? {1'b0, {(PROD_W - 1) {1'b1}}}
                                   : {square_value[PROD_W-2:0], 1'b0};

  // Scale the 16-bit operand into a 32-bit term
  assign shift_term = PROD_W'($signed({operand_x, {DATA_W{1'b0}}}) >>> issue_cmd.shift);

  // Add or subtract with 16-bit saturation
  assign alu_sum = (issue_cmd.op == OP_SUB)
      ? {operand_x[DATA_W-1], operand_x} - {operand_y[DATA_W-1], operand_y}
      : {operand_x[DATA_W-1], operand_x} + {operand_y[DATA_W-1], operand_y};
  assign alu_overflow = alu_sum[DATA_W] ^ alu_sum[DATA_W-1];
  assign alu_value = alu_overflow ? (alu_sum[DATA_W] ? {1'b1, {(DATA_W - 1) {1'b0}}}
                                                     : {1'b0, {(DATA_W - 1) {1'b1}}})
                                  : alu_sum[DATA_W-1:0];

  // Execute registers capture every cycle. Control point: the issue hold
  // also forces a write-back in the capture frame.
  always_comb begin
    state_d.exec_valid = !mission_clear && (state_q.issue_valid || issue_hold);
    state_d.exec_op = issue_cmd.op;
    state_d.exec_dst = issue_cmd.dst;
    state_d.exec_src = issue_cmd.src;

    case (issue_cmd.op)
      OP_MAC, OP_MSU, OP_MUL: begin
        state_d.exec_term = mult_lmult;
        state_d.exec_term_sat = mult_sat;
      end
      OP_SQA: begin
        state_d.exec_term = square_lmult;
        state_d.exec_term_sat = square_sat;
      end
      default: begin
        state_d.exec_term = shift_term;
        state_d.exec_term_sat = 1'b0;
      end
    endcase

    case (issue_cmd.op)
      OP_ADD, OP_SUB: begin
        state_d.exec_small = alu_value;
        state_d.exec_small_sat = alu_overflow;
      end
      OP_CMP: begin
        state_d.exec_small = operand_y;
        state_d.exec_small_sat = 1'b0;
      end
      default: begin
        state_d.exec_small = operand_x;
        state_d.exec_small_sat = 1'b0;
      end
    endcase
  end

  // Write-back stage: shift-accumulate units, rounder, comparator

  sample_op_e exec_op;
  logic [ACC_W-1:0] exec_addend;
  logic exec_subtract;
  logic exec_load;
  logic exec_writes_acc;
  logic exec_writes_gpr;
  logic [NUM_ACC-1:0][ACC_W-1:0] sac_sum;
  logic [ACC_W-1:0] source_acc;
  logic [PROD_W-1:0] result_sat_value;
  logic result_saturated;
  logic result_guard_ones;
  logic result_guard_zeros;
  logic [PROD_W-1:0] source_sat_value;
  logic source_saturated;
  logic source_guard_ones;
  logic source_guard_zeros;
  logic [DATA_W-1:0] round_value;
  logic round_saturated;
  logic round_guard_ones;
  logic round_guard_zeros;
  logic compare_greater;
  logic [7:0] compare_nibble_greater;
  logic [7:0] compare_nibble_equal;
  logic [PROD_W-1:0] best_next;

  assign exec_op = state_q.exec_op;
  assign exec_addend = {{(ACC_W - PROD_W) {state_q.exec_term[PROD_W-1]}}, state_q.exec_term};
  assign exec_subtract = exec_op inside {OP_SSB, OP_MSU};
  assign exec_load = exec_op inside {OP_MUL, OP_LDA};
  assign exec_writes_acc = state_q.exec_valid && op_writes_acc(exec_op);
  assign exec_writes_gpr = state_q.exec_valid && op_writes_gpr(exec_op);

  // One adder per accumulator; guard bits absorb overflow
  for (genvar unit = 0; unit < NUM_ACC; unit++) begin : g_sac
    logic [ACC_W-1:0] base;
    logic write;

    assign base = exec_load ? '0 : state_q.acc[unit];
    assign sac_sum[unit] = base + (exec_subtract ? ~exec_addend : exec_addend)
        + ACC_W'(exec_subtract);
    assign write = exec_writes_acc && (state_q.exec_dst == REG_IDX_W'(unit));
    assign state_d.acc[unit] = mission_clear ? '0 : (write ? sac_sum[unit] : state_q.acc[unit]);
  end

  assign source_acc = state_q.acc[state_q.exec_src];

  blh_tb_sample_sat32 u_result_sat (
      .acc        (sac_sum[state_q.exec_dst]),
      .force_fit  (tp_en[TP_SAT32] && state_q.ctrl_point[2]),
      .value      (result_sat_value),
      .saturated  (result_saturated),
      .guard_ones (result_guard_ones),
      .guard_zeros(result_guard_zeros)
  );

  blh_tb_sample_sat32 u_source_sat (
      .acc        (source_acc),
      .force_fit  (tp_en[TP_SAT32] && state_q.ctrl_point[3]),
      .value      (source_sat_value),
      .saturated  (source_saturated),
      .guard_ones (source_guard_ones),
      .guard_zeros(source_guard_zeros)
  );

  blh_tb_sample_round u_round (
      .acc        (source_acc),
      .force_fit  (tp_en[TP_ROUND] && state_q.ctrl_point[4]),
      .value      (round_value),
      .saturated  (round_saturated),
      .guard_ones (round_guard_ones),
      .guard_zeros(round_guard_zeros)
  );

  blh_tb_sample_compare u_compare (
      .candidate     (source_sat_value),
      .reference     (state_q.best),
      .force_equal   ({3{tp_en[TP_COMPARE]}} & state_q.ctrl_point[7:5]),
      .greater       (compare_greater),
      .nibble_greater(compare_nibble_greater),
      .nibble_equal  (compare_nibble_equal)
  );

  // General registers
  for (genvar index = 0; index < NUM_GPR; index++) begin : g_gpr
    logic write;

    assign write = exec_writes_gpr && (state_q.exec_dst == REG_IDX_W'(index));
    always_comb begin
      state_d.gpr[index] = state_q.gpr[index];
      if (mission_clear) begin
        state_d.gpr[index] = '0;
      end else if (write) begin
        state_d.gpr[index] = (exec_op == OP_RND) ? round_value : state_q.exec_small;
      end
    end
  end

  // Best value and its index
  assign best_next = compare_greater ? source_sat_value : state_q.best;

  always_comb begin
    state_d.best = state_q.best;
    state_d.best_index = state_q.best_index;
    if (mission_clear || (state_q.exec_valid && (exec_op == OP_CLB))) begin
      state_d.best = {1'b1, {(PROD_W - 1) {1'b0}}};
      state_d.best_index = '0;
    end else if (state_q.exec_valid && (exec_op == OP_CMP) && compare_greater) begin
      state_d.best = source_sat_value;
      state_d.best_index = state_q.exec_small[INDEX_W-1:0];
    end
  end

  // Result register
  always_comb begin
    state_d.out_valid  = !mission_clear && state_q.exec_valid && (exec_op != OP_NOP);
    state_d.out_result = state_q.out_result;
    state_d.out_flags  = state_q.out_flags;
    if (state_q.exec_valid) begin
      case (exec_op)
        OP_SAC, OP_SSB, OP_MAC, OP_MSU, OP_SQA, OP_MUL, OP_LDA: begin
          state_d.out_result = result_sat_value;
          state_d.out_flags = '{
              greater: 1'b0,
              saturated: result_saturated || state_q.exec_term_sat
          };
        end
        OP_RND: begin
          state_d.out_result = {{(PROD_W - DATA_W) {round_value[DATA_W-1]}}, round_value};
          state_d.out_flags  = '{greater: 1'b0, saturated: round_saturated};
        end
        OP_ADD, OP_SUB, OP_MOV: begin
          state_d.out_result = {
            {(PROD_W - DATA_W) {state_q.exec_small[DATA_W-1]}}, state_q.exec_small
          };
          state_d.out_flags = '{greater: 1'b0, saturated: state_q.exec_small_sat};
        end
        OP_CMP: begin
          state_d.out_result = best_next;
          state_d.out_flags  = '{greater: compare_greater, saturated: source_saturated};
        end
        OP_RDA: begin
          state_d.out_result = source_sat_value;
          state_d.out_flags  = '{greater: 1'b0, saturated: source_saturated};
        end
        OP_RDX: begin
          state_d.out_result = PROD_W'(state_q.best_index);
          state_d.out_flags  = '0;
        end
        OP_CLB: begin
          state_d.out_result = {1'b1, {(PROD_W - 1) {1'b0}}};
          state_d.out_flags  = '0;
        end
        default: ;
      endcase
    end
  end

  assign out_valid  = state_q.out_valid;
  assign out_result = state_q.out_result;
  assign out_flags  = state_q.out_flags;

  // Test points

  logic [ NUM_OBS-1:0] obs_net;
  logic [OBS_FOLD-1:0] mult_fold;
  logic [OBS_FOLD-1:0] square_fold;

  // Fold a wide value into the observation width
  function automatic logic [OBS_FOLD-1:0] fold(input logic [ACC_W-1:0] value);
    fold = '0;
    for (int unsigned index = 0; index < ACC_W; index++) begin
      fold[index%OBS_FOLD] ^= value[index];
    end
  endfunction

  // Control-point flops are loaded by scan and hold through capture
  assign state_d.ctrl_point = state_q.ctrl_point;

  // Observe points fold into the observation flops
  assign obs_net[7:0] = {8{tp_en[TP_OBS_COMPARE]}}
      & (compare_nibble_greater ^ {compare_nibble_equal[3:0], compare_nibble_equal[7:4]});
  assign obs_net[11:8] = {4{tp_en[TP_OBS_SAT]}} & {
    result_guard_ones ^ source_guard_zeros,
    result_guard_zeros ^ round_guard_ones,
    source_guard_ones ^ round_guard_zeros,
    alu_overflow
  };
  assign obs_net[15:12] = {4{tp_en[TP_OBS_MULT]}} & {
    mult_overflow,
    square_overflow,
    mult_product[PROD_W-1],
    square_value[PROD_W-1]
  };
  assign mult_fold = fold(ACC_W'(mult_product));
  assign square_fold = fold(ACC_W'(square_value));
  assign obs_net[16+:2*OBS_FOLD] = {2 * OBS_FOLD{tp_en[TP_OBS_MULT]}} & {mult_fold, square_fold};

  for (genvar unit = 0; unit < NUM_ACC; unit++) begin : g_obs_sac
    logic [OBS_FOLD-1:0] sum_fold;

    assign sum_fold = fold(sac_sum[unit]);
    assign obs_net[16+(2+unit)*OBS_FOLD+:OBS_FOLD] = {OBS_FOLD{tp_en[TP_OBS_SAT]}} & sum_fold;
  end

  assign state_d.obs = state_q.obs ^ obs_net;

endmodule
