// Four-phase handshake responder

module blh_tb_handshake
  import blh_tb_part_pkg::*;
#(
    parameter string NAME = "handshake"
) (
    input logic clk,
    input logic por_n,
    input logic req,
    input blh_tb_handshake_knobs_t knobs,
    output logic ack,
    output logic active,
    output logic busy,
    output int unsigned protocol_errors
);

  typedef enum logic [1:0] {
    IDLE,
    RISING,
    HIGH,
    FALLING
  } state_e;

  state_e state_q;
  logic [15:0] count_q;
  logic req_q;

  assign active = (state_q == HIGH) || (state_q == FALLING);
  assign busy = (state_q != IDLE);
  assign ack = active || knobs.stuck_high;

  // Answer the request after the programmed latencies
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      state_q <= IDLE;
      count_q <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (req && !knobs.never_rise) begin
            if (knobs.rise_latency == 0) begin
              state_q <= HIGH;
            end else begin
              state_q <= RISING;
              count_q <= knobs.rise_latency;
            end
          end else if (req) begin
            state_q <= RISING;
            count_q <= knobs.rise_latency;
          end
        end
        RISING: begin
          if (!req) begin
            state_q <= IDLE;
          end else if (!knobs.never_rise) begin
            if (count_q <= 16'd1) state_q <= HIGH;
            else count_q <= count_q - 16'd1;
          end
        end
        HIGH: begin
          if (!req && !knobs.never_fall) begin
            if (knobs.fall_latency == 0) begin
              state_q <= IDLE;
            end else begin
              state_q <= FALLING;
              count_q <= knobs.fall_latency;
            end
          end
        end
        default: begin
          if (req) begin
            state_q <= HIGH;
          end else if (count_q <= 16'd1) begin
            state_q <= IDLE;
          end else begin
            count_q <= count_q - 16'd1;
          end
        end
      endcase
    end
  end

  // Flag a request that rises while the acknowledge is high
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      req_q <= 1'b0;
      protocol_errors <= 0;
    end else begin
      req_q <= req;
      if (req && !req_q && ack) begin
        protocol_errors <= protocol_errors + 1;
        $display("%t ERROR %s: request rose while the acknowledge was high", $realtime, NAME);
      end
    end
  end

endmodule
