// Queue order tracker for the proofs

module blh_formal_tracker #(
    parameter type data_t = logic,
    parameter int unsigned COUNT_W = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push_fire,
    input  logic                pop_fire,
    input  logic                select,
    input  data_t               push_data,
    input  logic  [COUNT_W-1:0] count,
    output logic                tracking_q,
    output data_t               tracked_q,
    output logic  [COUNT_W-1:0] ahead_q
);

  // Follow one pushed entry, chosen freely, and count the entries ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (tracking_q) begin
      if (pop_fire) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end else if (push_fire && select) begin
      tracking_q <= 1'b1;
      tracked_q  <= push_data;
      ahead_q    <= count - COUNT_W'(pop_fire);
    end
  end

endmodule
