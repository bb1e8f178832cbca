// Clock and reset under traffic for the lane testbenches

  logic clk;
  logic rst_n;
  logic run;
  event traffic_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Run CYCLES cycles of traffic with a reset landing in mid-transfer every
  // RESET_PERIOD cycles, then stop the lanes for the judgement
  initial begin
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    run = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % RESET_PERIOD == RESET_PERIOD - 1) begin
        $display("cycle %0d: reset under traffic", cycle + 1);
        #3 rst_n = 1'b0;
        @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    run = 1'b0;
    @(posedge clk);
    ->traffic_done;
  end
