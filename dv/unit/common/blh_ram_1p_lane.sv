// One-port RAM unit testbench lane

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
