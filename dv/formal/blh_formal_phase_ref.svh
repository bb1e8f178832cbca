// Phase reference for the proofs

  logic phase_ref;
  logic [1:0] phase_q;

  // Give phase_ref one cycle in every four, from any starting phase
  always_ff @(posedge clk) begin
    phase_q <= phase_q + 2'd1;
  end

  assign phase_ref = (phase_q == 2'd0);
