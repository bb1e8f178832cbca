// Watched index of the proofs

  logic [$bits(watched)-1:0] watched_q;

  // Hold watched for the whole trace. Its first value is free, so one proof
  // covers every index.
  always_ff @(posedge clk) begin
    watched_q <= watched;
  end

  always_comb begin
    if (started_q) begin
      assume (watched == watched_q);
    end
  end
