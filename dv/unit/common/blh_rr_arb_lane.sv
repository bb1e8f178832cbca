// Round-robin arbiter unit testbench lane

module blh_rr_arb_lane #(
    parameter int unsigned N = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   errors,
    output int   grants,
    output int   worst_wait
);

  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;
  int last_winner;
  int unsigned wait_grants[N];
  int unsigned request_percent;

  blh_rr_arb #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  // Find the expected winner by scanning from the one after the last winner
  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] requests, input int after);
    logic [N-1:0] result;
    result = '0;
    for (int unsigned offset = 1; offset <= N; offset++) begin
      int unsigned index;
      index = (after + offset) % N;
      if (requests[index] && result == '0) begin
        result[index] = 1'b1;
      end
    end
    return result;
  endfunction

  initial begin
    errors = 0;
    grants = 0;
    worst_wait = 0;
    request_percent = 50;
  end

  // Requesters hold their request until granted and advanced
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !run) begin
      request <= '0;
      advance <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!request[index] || (grant[index] && advance)) begin
          request[index] <= ($urandom_range(99) < request_percent);
        end
      end
      advance <= ($urandom_range(99) < 70);
      if ($urandom_range(499) == 0) begin
        request_percent <= 5 + 45 * $urandom_range(2);
      end
    end
  end

  // Check the grant against the reference before each edge
  always @(negedge clk) begin
    if (!rst_n) begin
      last_winner = N - 1;
      for (int unsigned index = 0; index < N; index++) begin
        wait_grants[index] = 0;
      end
    end else begin
      if (grant != expected_grant(request, last_winner)) begin
        $display("ERROR N=%0d: request %b after %0d granted %b, expected %b", N, request,
                 last_winner, grant, expected_grant(request, last_winner));
        errors++;
      end
      if (!$onehot0(grant) || (grant & ~request) != '0 || ((request != '0) != (grant != '0))) begin
        $display("ERROR N=%0d: grant %b for request %b", N, grant, request);
        errors++;
      end

      // Track fairness in advanced grants
      if (advance && grant != '0) begin
        grants++;
        for (int unsigned index = 0; index < N; index++) begin
          if (grant[index]) begin
            last_winner = index;
            wait_grants[index] = 0;
          end else if (request[index]) begin
            wait_grants[index]++;
            if (int'(wait_grants[index]) > worst_wait) begin
              worst_wait = wait_grants[index];
            end
            if (wait_grants[index] >= N) begin
              $display("ERROR N=%0d: requester %0d passed over %0d times", N, index,
                       wait_grants[index]);
              errors++;
            end
          end
        end
      end
    end
  end

endmodule
