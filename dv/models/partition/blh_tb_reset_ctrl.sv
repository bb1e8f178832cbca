// Partition reset controller

module blh_tb_reset_ctrl
  import blh_tb_part_pkg::*;
(
    input logic clk,
    input logic por_n,
    input logic reset_req,
    output logic reset_done,
    input blh_tb_handshake_knobs_t knobs,
    output logic domain_reset,
    output int unsigned protocol_errors
);

  logic handshake_busy;

  blh_tb_handshake #(
      .NAME("reset controller")
  ) u_handshake (
      .clk            (clk),
      .por_n          (por_n),
      .req            (reset_req),
      .knobs          (knobs),
      .ack            (reset_done),
      .active         (),
      .busy           (handshake_busy),
      .protocol_errors(protocol_errors)
  );

  // Keep every domain in reset from the request until done falls
  assign domain_reset = !por_n || reset_req || handshake_busy;

endmodule
