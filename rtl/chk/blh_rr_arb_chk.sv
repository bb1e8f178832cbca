// Round-robin arbiter checker

module blh_rr_arb_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  logic reset_active;
  logic taken;
  int unsigned passed_q[N];

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;
  assign taken = advance && (grant != '0);

  // Count grants that pass over each waiting requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '{default: 0};
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (request[index] && !(advance && grant[index])) begin
          if (taken) begin
            passed_q[index] <= passed_q[index] + 1;
          end
        end else begin
          passed_q[index] <= 0;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Grants one-hot, only to requesters, never idle with a request
  grant_one_hot :
  assert property ($onehot0(grant));

  grant_only_requested :
  assert property ((grant & ~request) == '0);

  grant_when_requested :
  assert property (request != '0 |-> grant != '0);

  // A steady requester is served within N grants
  for (genvar index = 0; index < N; index++) begin : g_fair
    served_within_n :
    assert property (passed_q[index] < N);
  end

  // Corners worth seeing
  requester_passed_over :
  cover property (taken && (passed_q[0] != 0) && request[0] && !grant[0]);

endmodule

bind blh_rr_arb blh_rr_arb_chk #(
    .N(N)
) rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
