// Round-robin arbiter proof

module blh_rr_arb_formal #(
    parameter int unsigned N = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] request,
    input logic                 advance,
    input logic [$clog2(N)-1:0] watched
);

  localparam int unsigned INDEX_W = $clog2(N);
  localparam int unsigned COUNT_W = $clog2(N + 1);

  logic [N-1:0] grant;
  logic watched_request;
  logic watched_served;
  logic other_served;
  logic waiting_q;
  logic [COUNT_W-1:0] passed_q;
  logic [COUNT_W-1:0] above_count;
  logic [INDEX_W-1:0] distance;

  blh_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  `include "blh_formal_reset_start.svh"

  `include "blh_formal_watched.svh"

  assign watched_request = request[watched];
  assign watched_served = advance && grant[watched];
  assign other_served = advance && (grant != '0) && !grant[watched];

  // Keep the watched request steady until it is served
  always_comb begin
    if (rst_n && waiting_q) begin
      assume (watched_request);
    end
  end

  // Count grants that pass over the watched requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      passed_q  <= '0;
    end else if (watched_request && !watched_served) begin
      waiting_q <= 1'b1;
      if (other_served) begin
        passed_q <= passed_q + 1'b1;
      end
    end else begin
      waiting_q <= 1'b0;
      passed_q  <= '0;
    end
  end

  // Grants one-hot, only to requesters, never idle with a request
  always_comb begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request) == '0);
      assert ((request == '0) || (grant != '0));
    end
  end

  // Serve the watched requester within N grants
  always_comb begin
    if (rst_n) begin
      assert (int'(passed_q) < int'(N));
    end
  end

  // Positions left before the watched requester. The pointer marks every
  // position above the last winner, so its ones form a run up to the top.
  always_comb begin
    above_count = '0;
    for (int unsigned index = 0; index < N; index++) begin
      above_count = above_count + COUNT_W'(u_arb.above_last_q[index]);
    end
  end

  assign distance = INDEX_W'(int'(watched) + int'(above_count));

  always_comb begin
    if (rst_n) begin
      assert (!u_arb.above_last_q[0]);
      assert (((u_arb.above_last_q << 1) & ~u_arb.above_last_q) == '0);
      if (waiting_q) begin
        assert (int'(passed_q) + int'(distance) <= int'(N) - 1);
      end else begin
        assert (passed_q == '0);
      end
    end
  end

  // See the watched requester passed over by every other one
  always_comb begin
    if (rst_n) begin
      cover (watched_served && (int'(passed_q) == int'(N) - 1));
    end
  end

endmodule
