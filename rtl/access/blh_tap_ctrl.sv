// IEEE 1149.1 TAP controller

module blh_tap_ctrl
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input  logic tck,
    input  logic tck_rst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // Register-access data register
    output logic                regacc_update,
    output logic [REGACC_W-1:0] regacc_shift,
    input  logic [REGACC_W-1:0] regacc_status
);

  localparam int unsigned IR_W = 4;
  localparam int unsigned IDCODE_W = 32;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [IR_W-1:0] IR_REGACC = 4'b1000;

  typedef enum logic [3:0] {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  tap_state_e state_q;
  tap_state_e state_d;
  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;
  logic [REGACC_W-1:0] dr_shift_q;
  logic [REGACC_W-1:0] dr_shift_d;
  logic tdo_d;

  // Step the state machine on TMS
  always_comb begin
    state_d = state_q;
    case (state_q)
      TAP_RESET: state_d = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE: state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR: state_d = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR: state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR: state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR: state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR: state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR: state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR: state_d = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR: state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR: state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR: state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR: state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR: state_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      default: state_d = TAP_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state_q <= TAP_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // Instruction register
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      ir_shift_q <= '0;
      ir_q <= IR_IDCODE;
    end else begin
      if (state_q == TAP_CAPTURE_IR) begin
        ir_shift_q <= IR_CAPTURE;
      end else if (state_q == TAP_SHIFT_IR) begin
        ir_shift_q <= {tdi, ir_shift_q[IR_W-1:1]};
      end
      if (state_q == TAP_RESET) begin
        ir_q <= IR_IDCODE;
      end else if (state_q == TAP_UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end
    end
  end

  // Data registers share one shift register, entered at the selected length
  always_comb begin
    dr_shift_d = dr_shift_q;
    if (state_q == TAP_CAPTURE_DR) begin
      case (ir_q)
        IR_IDCODE: dr_shift_d = REGACC_W'(TAP_IDCODE);
        IR_REGACC: dr_shift_d = regacc_status;
        default:   dr_shift_d = '0;
      endcase
    end else if (state_q == TAP_SHIFT_DR) begin
      dr_shift_d = dr_shift_q >> 1;
      case (ir_q)
        IR_IDCODE: dr_shift_d[IDCODE_W-1] = tdi;
        IR_REGACC: dr_shift_d[REGACC_W-1] = tdi;
        default:   dr_shift_d[0] = tdi;
      endcase
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      dr_shift_q <= '0;
    end else if (state_q == TAP_CAPTURE_DR || state_q == TAP_SHIFT_DR) begin
      dr_shift_q <= dr_shift_d;
    end
  end

  // Update of the register-access register
  assign regacc_update = (state_q == TAP_UPDATE_DR) && (ir_q == IR_REGACC);
  assign regacc_shift = dr_shift_q;

  // TDO on the falling edge
  assign tdo_d = (state_q == TAP_SHIFT_IR) ? ir_shift_q[0] : dr_shift_q[0];

  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= tdo_d;
      tdo_en <= (state_q == TAP_SHIFT_DR) || (state_q == TAP_SHIFT_IR);
    end
  end

endmodule
