// One-port RAM unit testbench

module blh_ram_1p_lane #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   reads,
    output int   held_checks
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic enable;
  logic write_en;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] model[DEPTH];
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] expected;
  logic expected_known;
  logic read_last;

  blh_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk       (clk),
      .enable    (enable),
      .write_en  (write_en),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  // Make a random word of any width
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] bits;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      bits[bit_index] = 1'($urandom);
    end
    return bits;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    held_checks = 0;
    written = '0;
    expected_known = 1'b0;
    read_last = 1'b0;
  end

  // Drive a random access after each edge
  always @(posedge clk) begin
    enable <= run && ($urandom_range(99) < 60);
    write_en <= ($urandom_range(99) < 40);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    write_data <= random_word();
  end

  // Check read data, then apply this cycle's access to the model
  always @(negedge clk) begin
    if (expected_known) begin
      if (read_data != expected) begin
        $display("ERROR %0dx%0d: read_data %h, expected %h", DEPTH, WIDTH, read_data, expected);
        errors++;
      end
      if (!read_last) begin
        held_checks++;
      end
    end
    read_last = 1'b0;
    if (enable && !write_en) begin
      expected_known = written[addr];
      expected = model[addr];
      read_last = 1'b1;
      reads++;
    end
    if (enable && write_en) begin
      model[addr]   = write_data;
      written[addr] = 1'b1;
    end
  end

endmodule

module blh_ram_1p_tb;

  import blh_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LANES = 3;

  logic clk;
  logic run;
  int errors[LANES];
  int reads[LANES];
  int held_checks[LANES];
  int total_errors;

  // Table-sized, flop-sized and odd-depth lanes
  blh_ram_1p_lane #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_ENTRY_W)
  ) lane_table (
      .clk        (clk),
      .run        (run),
      .errors     (errors[0]),
      .reads      (reads[0]),
      .held_checks(held_checks[0])
  );

  blh_ram_1p_lane #(
      .DEPTH(16),
      .WIDTH(32)
  ) lane_small (
      .clk        (clk),
      .run        (run),
      .errors     (errors[1]),
      .reads      (reads[1]),
      .held_checks(held_checks[1])
  );

  blh_ram_1p_lane #(
      .DEPTH(6),
      .WIDTH(7)
  ) lane_odd (
      .clk        (clk),
      .run        (run),
      .errors     (errors[2]),
      .reads      (reads[2]),
      .held_checks(held_checks[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    run = 1'b0;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (2) @(posedge clk);

    // Judge the run
    total_errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d reads, %0d hold checks, %0d errors", lane, reads[lane],
               held_checks[lane], errors[lane]);
      total_errors += errors[lane];
      if (reads[lane] < 3000 || held_checks[lane] < 3000) begin
        $display("ERROR lane %0d: too few reads or hold checks", lane);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: blh_ram_1p_tb with %0d errors", total_errors);
    end
    $display("PASS: blh_ram_1p_tb");
    $finish;
  end

endmodule
