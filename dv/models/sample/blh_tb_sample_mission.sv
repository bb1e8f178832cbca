// Sample partition mission traffic and checker

module blh_tb_sample_mission
  import blh_tb_sample_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned ISSUE_PERCENT = 70,
    parameter longint unsigned MAX_LATENCY = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_service,
    output logic                       in_valid,
    output sample_cmd_t                in_cmd,
    output logic          [DATA_W-1:0] in_a,
    output logic          [DATA_W-1:0] in_b,
    input  logic                       out_valid,
    input  logic          [PROD_W-1:0] out_result,
    input  sample_flags_t              out_flags,
    output logic          [      31:0] error_count,
    output logic          [      31:0] op_count
);

  typedef struct {
    logic [PROD_W-1:0] result;
    sample_flags_t flags;
    sample_cmd_t cmd;
    longint unsigned issued;
  } expect_t;

  // Reference state, held as plain integers
  longint model_acc[NUM_ACC];
  longint model_gpr[NUM_GPR];
  longint model_best;
  int unsigned model_index;

  expect_t pending[$];
  longint unsigned service_cycles;
  int unsigned saturated_count;
  int unsigned greater_count;
  logic last_wrote_gpr[NUM_GPR];
  logic last_wrote_best;
  int unsigned random_state;

  // Fixed-point reference arithmetic

  function automatic longint wrap40(input longint value);
    return (value <<< 24) >>> 24;
  endfunction

  function automatic longint clip(input longint value, input longint low, input longint high,
                                  output logic clipped);
    clipped = (value < low) || (value > high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint sat32(input longint value, output logic clipped);
    return clip(value, -(64'sd1 <<< 31), (64'sd1 <<< 31) - 1, clipped);
  endfunction

  function automatic longint sat16(input longint value, output logic clipped);
    return clip(value, -32768, 32767, clipped);
  endfunction

  function automatic longint from16(input logic [DATA_W-1:0] value);
    return longint'($signed(value));
  endfunction

  // Doubled product as in the 16Q15 multiply
  function automatic longint lmult(input longint x, input longint y, output logic clipped);
    return sat32(2 * x * y, clipped);
  endfunction

  // Operand placed in the upper half and scaled down
  function automatic longint scaled(input longint x, input logic [SHIFT_W-1:0] shift);
    return (x * 65536) >>> shift;
  endfunction

  function automatic longint round16(input longint acc, output logic clipped);
    return sat16((acc + 32768) >>> 16, clipped);
  endfunction

  function automatic longint operand(input sample_sel_e sel, input logic [DATA_W-1:0] a,
                                     input logic [DATA_W-1:0] b);
    case (sel)
      SEL_A: return from16(a);
      SEL_B: return from16(b);
      SEL_GPR0: return model_gpr[0];
      SEL_GPR1: return model_gpr[1];
      SEL_GPR2: return model_gpr[2];
      SEL_BEST: return model_best >>> 16;
      SEL_MIN: return -32768;
      default: return 32767;
    endcase
  endfunction

  // Apply one command to the model and return its expected result
  function automatic logic apply_command(input sample_cmd_t cmd, input logic [DATA_W-1:0] a,
                                         input logic [DATA_W-1:0] b, output expect_t expected);
    longint x;
    longint y;
    longint term;
    longint value;
    logic   term_clipped;
    logic   clipped;
    logic   greater;

    x = operand(cmd.x_sel, a, b);
    y = operand(cmd.y_sel, a, b);
    term_clipped = 1'b0;
    clipped = 1'b0;
    greater = 1'b0;
    expected.cmd = cmd;

    case (cmd.op)
      OP_SAC, OP_SSB, OP_LDA, OP_MAC, OP_MSU, OP_SQA, OP_MUL: begin
        case (cmd.op)
          OP_MAC, OP_MSU, OP_MUL: term = lmult(x, y, term_clipped);
          OP_SQA: term = lmult(x, x, term_clipped);
          default: term = scaled(x, cmd.shift);
        endcase
        case (cmd.op)
          OP_SSB, OP_MSU: value = model_acc[cmd.dst] - term;
          OP_LDA, OP_MUL: value = term;
          default: value = model_acc[cmd.dst] + term;
        endcase
        model_acc[cmd.dst] = wrap40(value);
        value = sat32(model_acc[cmd.dst], clipped);
        clipped = clipped || term_clipped;
      end
      OP_RND: begin
        value = round16(model_acc[cmd.src], clipped);
        if (int'(cmd.dst) < NUM_GPR) model_gpr[cmd.dst] = value;
      end
      OP_ADD, OP_SUB, OP_MOV: begin
        case (cmd.op)
          OP_ADD:  value = sat16(x + y, clipped);
          OP_SUB:  value = sat16(x - y, clipped);
          default: value = x;
        endcase
        if (int'(cmd.dst) < NUM_GPR) model_gpr[cmd.dst] = value;
      end
      OP_CMP: begin
        value   = sat32(model_acc[cmd.src], clipped);
        greater = value > model_best;
        if (greater) begin
          model_best  = value;
          model_index = int'(y[INDEX_W-1:0]);
        end
        value = model_best;
      end
      OP_RDA:  value = sat32(model_acc[cmd.src], clipped);
      OP_RDX:  value = longint'(model_index);
      OP_CLB: begin
        model_best = -(64'sd1 <<< 31);
        model_index = 0;
        value = model_best;
      end
      default: return 1'b0;
    endcase

    expected.result = PROD_W'(value);
    expected.flags  = '{greater: greater, saturated: clipped};
    return 1'b1;
  endfunction

  // Stimulus

  function automatic int unsigned next_random();
    random_state = $urandom(random_state);
    return random_state;
  endfunction

  // Operands lean on the saturation corners
  function automatic logic [DATA_W-1:0] random_operand();
    case (next_random() % 8)
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return DATA_W'(next_random() % 16);
      3: return DATA_W'(-(next_random() % 16));
      default: return DATA_W'(next_random());
    endcase
  endfunction

  function automatic logic reads_stale(input sample_sel_e x_sel, input sample_sel_e y_sel);
    sample_sel_e sels[2];
    sels = '{x_sel, y_sel};
    foreach (sels[i]) begin
      case (sels[i])
        SEL_GPR0: if (last_wrote_gpr[0]) return 1'b1;
        SEL_GPR1: if (last_wrote_gpr[1]) return 1'b1;
        SEL_GPR2: if (last_wrote_gpr[2]) return 1'b1;
        SEL_BEST: if (last_wrote_best) return 1'b1;
        default:  ;
      endcase
    end
    return 1'b0;
  endfunction

  // Reset values of the core
  function automatic void reset_model();
    foreach (model_acc[i]) model_acc[i] = 0;
    foreach (model_gpr[i]) model_gpr[i] = 0;
    model_best  = -(64'sd1 <<< 31);
    model_index = 0;
    foreach (last_wrote_gpr[i]) last_wrote_gpr[i] = 1'b0;
    last_wrote_best = 1'b0;
  endfunction

  // Remember what the last command writes, since the next one reads too early
  function automatic void note_writes(input logic issue, input sample_op_e op,
                                      input logic [REG_IDX_W-1:0] dst);
    foreach (last_wrote_gpr[i]) begin
      last_wrote_gpr[i] = issue && op_writes_gpr(op) && (dst == REG_IDX_W'(i));
    end
    last_wrote_best = issue && (op inside {OP_CMP, OP_CLB});
  endfunction

  // Issue and check

  initial begin
    random_state = SEED;
  end

  // Reset at the domain edge only, as the core's mission clear does. A short
  // por_n between two edges of a ratioed domain then leaves both as they were.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_cmd <= '0;
      in_a <= '0;
      in_b <= '0;
      error_count <= '0;
      op_count <= '0;
      service_cycles <= 0;
      pending.delete();
      reset_model();
      saturated_count <= 0;
      greater_count   <= 0;
    end else begin
      sample_cmd_t cmd;
      logic [$bits(sample_cmd_t)-1:0] raw_cmd;
      logic [DATA_W-1:0] a;
      logic [DATA_W-1:0] b;
      expect_t expected;
      logic issue;
      logic overdue;

      // Check the result port
      if (out_valid) begin
        if (pending.size() == 0) begin
          if (in_service) begin
            error_count <= error_count + 1;
            $display("%m: %0t: result %08h with no command outstanding", $time, out_result);
          end
        end else begin
          expected = pending.pop_front();
          if (in_service) begin
            op_count <= op_count + 1;
            saturated_count <= saturated_count + int'(expected.flags.saturated);
            greater_count <= greater_count + int'(expected.flags.greater);
            if ((out_result !== expected.result) || (out_flags !== expected.flags)) begin
              error_count <= error_count + 1;
              $display("%m: %0t: %s dst %0d src %0d: result %08h flags %b, expected %08h flags %b",
                       $time, expected.cmd.op.name(), expected.cmd.dst, expected.cmd.src,
                       out_result, out_flags, expected.result, expected.flags);
            end
          end
        end
      end

      // Flag a result that never came
      overdue = (pending.size() > 0) && (service_cycles > pending[0].issued + MAX_LATENCY);
      if (in_service && overdue) begin
        expected = pending.pop_front();
        error_count <= error_count + 1;
        $display("%m: %0t: no result for %s", $time, expected.cmd.op.name());
      end

      // Issue a command unless it reads a register the previous one writes
      issue = 1'b0;
      raw_cmd = $bits(sample_cmd_t)'(next_random());
      cmd = raw_cmd;
      a = random_operand();
      b = random_operand();
      if (in_service && ((next_random() % 100) < ISSUE_PERCENT) && !reads_stale(
              cmd.x_sel, cmd.y_sel
          )) begin
        issue = 1'b1;
        if (apply_command(cmd, a, b, expected)) begin
          expected.issued = service_cycles;
          pending.push_back(expected);
        end
      end
      note_writes(issue, cmd.op, cmd.dst);

      in_valid <= issue;
      in_cmd <= issue ? cmd : '0;
      in_a <= issue ? a : '0;
      in_b <= issue ? b : '0;
      if (in_service) service_cycles <= service_cycles + 1;
    end
  end

endmodule
