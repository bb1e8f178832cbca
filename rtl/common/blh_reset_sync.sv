// Reset synchronizer

module blh_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic [1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign sync_rst_n = sync_q[1];

endmodule
