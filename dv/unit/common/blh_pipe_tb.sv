// Register pipeline and synchronizer unit testbench

module blh_pipe_tb;

  import blh_pkg::*;

  localparam int unsigned CYCLES = 5000;
  localparam int unsigned DEEP = 3;
  localparam int unsigned SYNC_DEEP = 3;
  localparam int unsigned SAFE_DEEP = 2;

  logic clk;
  logic rst_n;
  blh_slice_status_t status_in;
  blh_slice_status_t status_one;
  blh_slice_status_t status_deep;
  blh_slice_status_t status_safe;
  logic bit_in;
  logic bit_sync2;
  logic bit_sync3;
  logic reset_in_n;
  logic reset_sync_n;

  // Reference history, newest first
  blh_slice_status_t status_history[$];
  logic bit_history[$];
  logic reset_history[$];
  int errors;
  int checks;
  int cycles_since_reset;
  logic checking;

  blh_pipe #(
      .STAGES(1),
      .data_t(blh_slice_status_t)
  ) pipe_one (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (status_in),
      .pipe_out(status_one)
  );

  blh_pipe #(
      .STAGES(DEEP),
      .data_t(blh_slice_status_t)
  ) pipe_deep (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (status_in),
      .pipe_out(status_deep)
  );

  blh_pipe #(
      .STAGES     (SAFE_DEEP),
      .data_t     (blh_slice_status_t),
      .RESET_VALUE(SLICE_STATUS_RESET)
  ) pipe_safe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (status_in),
      .pipe_out(status_safe)
  );

  blh_sync sync_default (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(bit_in),
      .sync_out(bit_sync2)
  );

  blh_sync #(
      .STAGES(SYNC_DEEP),
      .RESET_VALUE(1'b1)
  ) sync_deep (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(bit_in),
      .sync_out(bit_sync3)
  );

  blh_reset_sync reset_sync (
      .clk        (clk),
      .async_rst_n(reset_in_n),
      .sync_rst_n (reset_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected output of a delay line, or its reset value while history is short
  function automatic blh_slice_status_t status_after(input int unsigned stages,
                                                     input blh_slice_status_t reset_value);
    if (cycles_since_reset < int'(stages)) begin
      return reset_value;
    end
    return status_history[stages-1];
  endfunction

  function automatic logic bit_after(input int unsigned stages, input logic reset_value);
    if (cycles_since_reset < int'(stages)) begin
      return reset_value;
    end
    return bit_history[stages-1];
  endfunction

  // Status that shows a slice as guarded and recovering, everything else clear
  function automatic blh_slice_status_t status_not_free();
    blh_slice_status_t status;
    status = '0;
    status.guarded = 1'b1;
    status.recovering = 1'b1;
    return status;
  endfunction

  // Record inputs at each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_history.delete();
      bit_history.delete();
      cycles_since_reset = 0;
    end else begin
      status_history.push_front(status_in);
      bit_history.push_front(bit_in);
      cycles_since_reset++;
    end
  end

  always @(posedge clk or negedge reset_in_n) begin
    if (!reset_in_n) begin
      reset_history.delete();
    end else begin
      reset_history.push_front(1'b1);
    end
  end

  // Compare outputs halfway through each cycle, once reset has been applied
  always @(negedge clk) begin
    if (checking) begin
      checks++;
    end
    if (checking && (status_one !== status_after(
            1, '0
        ) || status_deep !== status_after(
            DEEP, '0
        ))) begin
      $display("ERROR at %0t: pipeline outputs %h %h, expected %h %h", $time, status_one,
               status_deep, status_after(1, '0), status_after(DEEP, '0));
      errors++;
    end
    if (checking && status_safe !== status_after(SAFE_DEEP, status_not_free())) begin
      $display("ERROR at %0t: pipeline with a set reset value gives %h, expected %h", $time,
               status_safe, status_after(SAFE_DEEP, status_not_free()));
      errors++;
    end
    if (checking && (bit_sync2 !== bit_after(
            2, 1'b0
        ) || bit_sync3 !== bit_after(
            SYNC_DEEP, 1'b1
        ))) begin
      $display("ERROR at %0t: synchronizer outputs %b %b, expected %b %b", $time, bit_sync2,
               bit_sync3, bit_after(2, 1'b0), bit_after(SYNC_DEEP, 1'b1));
      errors++;
    end
    if (checking && reset_sync_n !== (reset_history.size() >= 2)) begin
      $display("ERROR at %0t: reset synchronizer output %b after %0d edges", $time, reset_sync_n,
               reset_history.size());
      errors++;
    end
  end

  // Check the reset synchronizer asserts without a clock edge
  always @(negedge reset_in_n) begin
    #1;
    if (reset_sync_n !== 1'b0) begin
      $display("ERROR at %0t: reset synchronizer did not assert at once", $time);
      errors++;
    end
  end

  initial begin
    errors = 0;
    checks = 0;
    checking = 1'b0;
    rst_n = 1'b1;
    reset_in_n = 1'b1;
    status_in = '0;
    bit_in = 1'b0;
    #1;
    rst_n = 1'b0;
    reset_in_n = 1'b0;
    checking = 1'b1;
    #22;
    rst_n = 1'b1;
    reset_in_n = 1'b1;

    // Drive random inputs, with resets at random phases
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      status_in = blh_slice_status_t'({$urandom, $urandom});
      bit_in = 1'($urandom);
      if ($urandom_range(199) == 0) begin
        #($urandom_range(1, 3));
        rst_n = 1'b0;
        #($urandom_range(1, 12));
        if ($time % 5 == 0) #1;
        rst_n = 1'b1;
      end
      if ($urandom_range(99) == 0) begin
        #($urandom_range(1, 3));
        reset_in_n = 1'b0;
        #($urandom_range(1, 25));
        if ($time % 5 == 0) #1;
        reset_in_n = 1'b1;
      end
    end
    @(posedge clk);

    $display("%0d cycles checked, %0d errors", checks, errors);
    if (checks < int'(CYCLES)) begin
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: blh_pipe_tb with %0d errors", errors);
    end
    $display("PASS: blh_pipe_tb");
    $finish;
  end

endmodule
