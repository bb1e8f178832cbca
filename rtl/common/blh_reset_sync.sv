// Reset synchronizer

module blh_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic first_q;
  logic last_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      first_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      first_q <= 1'b1;
      last_q  <= first_q;
    end
  end

  // Pass the assertion straight through as well, so that a reset already low
  // at power-up reaches the flops behind it without waiting for an edge
  assign sync_rst_n = last_q & async_rst_n;

endmodule
