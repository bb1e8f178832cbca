// Sample partition definitions

package blh_tb_sample_pkg;

  // Datapath widths
  localparam int unsigned DATA_W = 16;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned NUM_ACC = 4;
  localparam int unsigned NUM_GPR = 3;
  localparam int unsigned REG_IDX_W = 2;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned INDEX_W = 8;

  // Test points
  localparam int unsigned NUM_TP = 8;
  localparam int unsigned NUM_CTRL_POINTS = 8;
  localparam int unsigned OBS_FOLD = 8;
  localparam int unsigned NUM_OBS = 16 + (2 + NUM_ACC) * OBS_FOLD;

  // Test-point enable bits
  localparam int unsigned TP_ISSUE_HOLD = 0;
  localparam int unsigned TP_SAT32 = 1;
  localparam int unsigned TP_ROUND = 2;
  localparam int unsigned TP_COMPARE = 3;
  localparam int unsigned TP_MULT_SAT = 4;
  localparam int unsigned TP_OBS_COMPARE = 5;
  localparam int unsigned TP_OBS_SAT = 6;
  localparam int unsigned TP_OBS_MULT = 7;

  // Operations
  typedef enum logic [3:0] {
    OP_NOP = 4'd0,
    OP_SAC = 4'd1,
    OP_SSB = 4'd2,
    OP_MAC = 4'd3,
    OP_MSU = 4'd4,
    OP_SQA = 4'd5,
    OP_MUL = 4'd6,
    OP_LDA = 4'd7,
    OP_RND = 4'd8,
    OP_ADD = 4'd9,
    OP_SUB = 4'd10,
    OP_MOV = 4'd11,
    OP_CMP = 4'd12,
    OP_RDA = 4'd13,
    OP_RDX = 4'd14,
    OP_CLB = 4'd15
  } sample_op_e;

  // Operand sources
  typedef enum logic [2:0] {
    SEL_A = 3'd0,
    SEL_B = 3'd1,
    SEL_GPR0 = 3'd2,
    SEL_GPR1 = 3'd3,
    SEL_GPR2 = 3'd4,
    SEL_BEST = 3'd5,
    SEL_MIN = 3'd6,
    SEL_MAX = 3'd7
  } sample_sel_e;

  localparam int unsigned NUM_SEL = 8;

  // Command word
  typedef struct packed {
    sample_op_e op;
    sample_sel_e x_sel;
    sample_sel_e y_sel;
    logic [REG_IDX_W-1:0] dst;
    logic [REG_IDX_W-1:0] src;
    logic [SHIFT_W-1:0] shift;
  } sample_cmd_t;

  // Result flags
  typedef struct packed {
    logic greater;
    logic saturated;
  } sample_flags_t;

  // Operations that write an accumulator
  function automatic logic op_writes_acc(input sample_op_e op);
    return op inside {OP_SAC, OP_SSB, OP_MAC, OP_MSU, OP_SQA, OP_MUL, OP_LDA};
  endfunction

  // Operations that write a general register
  function automatic logic op_writes_gpr(input sample_op_e op);
    return op inside {OP_RND, OP_ADD, OP_SUB, OP_MOV};
  endfunction

endpackage
