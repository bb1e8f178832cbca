// Register pipeline

module blh_pipe #(
    parameter int unsigned STAGES = 1,
    parameter type data_t = logic,
    parameter data_t RESET_VALUE = data_t'('0)
) (
    input  logic  clk,
    input  logic  rst_n,
    input  data_t pipe_in,
    output data_t pipe_out
);

  data_t stage_q[STAGES];

  // Reject an empty pipeline
  if (STAGES < 1) begin : g_stages_check
    $error("blh_pipe needs at least one stage");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= pipe_in;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign pipe_out = stage_q[STAGES-1];

endmodule
