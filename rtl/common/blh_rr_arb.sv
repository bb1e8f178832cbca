// Round-robin arbiter

module blh_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  localparam int unsigned WIDE = 2 * N;

  logic [N-1:0] above_last_q;
  logic [WIDE-1:0] request_wide;
  logic [WIDE-1:0] request_seen;
  logic [WIDE-1:0] first_wide;
  logic [N-1:0] grant_seen;
  logic [N-1:0] above_grant;

  // Find the first request in {request, request above the last winner}
  // with a log-depth prefix OR, so no carry chain runs across all bits.
  always_comb begin
    request_wide = {request, request & above_last_q};
    request_seen = request_wide;
    for (int unsigned step = 1; step < WIDE; step = step * 2) begin
      request_seen = request_seen | (request_seen << step);
    end
    first_wide = request_wide & ~(request_seen << 1);
  end

  assign grant = first_wide[N-1:0] | first_wide[WIDE-1:N];

  // Mark positions above the winner
  always_comb begin
    grant_seen = grant;
    for (int unsigned step = 1; step < N; step = step * 2) begin
      grant_seen = grant_seen | (grant_seen << step);
    end
    above_grant = grant_seen << 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last_q <= '0;
    end else if (advance && (request != '0)) begin
      above_last_q <= above_grant;
    end
  end

endmodule
