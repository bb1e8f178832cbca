// Bit synchronizer with a held output

module blh_sync_hold #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    input  logic hold,
    output logic sync_out
);

  logic first_q;
  logic last_q;

  // Set the second stage while hold is high. The OR in front of it shortens
  // the settling time of the first stage by one gate, and in return the
  // output is a single flop that a state machine can keep set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= RESET_VALUE;
      last_q  <= RESET_VALUE;
    end else begin
      first_q <= async_in;
      last_q  <= first_q || hold;
    end
  end

  assign sync_out = last_q;

endmodule
