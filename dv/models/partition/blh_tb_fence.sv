// Bus fence behind the quiesce handshake

module blh_tb_fence
  import blh_tb_part_pkg::*;
#(
    parameter int unsigned BUS_W = MISSION_BUS_W
) (
    input logic clk,
    input logic por_n,
    input logic quiesce_req,
    output logic quiesce_ack,
    input blh_tb_handshake_knobs_t knobs,
    input logic [BUS_W-1:0] bus_in,
    output logic [BUS_W-1:0] bus_out,
    output logic quiesced,
    output int unsigned protocol_errors
);

  blh_tb_handshake #(
      .NAME("fence")
  ) u_handshake (
      .clk            (clk),
      .por_n          (por_n),
      .req            (quiesce_req),
      .knobs          (knobs),
      .ack            (quiesce_ack),
      .active         (quiesced),
      .busy           (),
      .protocol_errors(protocol_errors)
  );

  // Hold the partition's primary inputs while quiesced
  assign bus_out = quiesced ? '0 : bus_in;

endmodule
