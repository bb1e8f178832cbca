// Port bit toggle recorder

module blh_port_toggle_bits #(
    parameter string       NAME  = "",
    parameter int unsigned WIDTH = 1
) (
    input logic [WIDTH-1:0] value,
    input int               file
);

  logic [WIDTH-1:0] previous;
  logic [WIDTH-1:0] rose;
  logic [WIDTH-1:0] fell;
  logic armed;

  // Arm one picosecond in, after the testbench drives its first values
  initial begin
    rose  = '0;
    fell  = '0;
    armed = 1'b0;
    #1;
    previous = value;
    armed = 1'b1;
  end

  // Record each bit that rose or fell
  always @(value) begin
    if (armed) begin
      rose |= value & ~previous;
      fell |= previous & ~value;
      previous = value;
    end
  end

  // Write one line per bit and direction
  final begin
    if (file != 0) begin
      for (int unsigned index = 0; index < WIDTH; index++) begin
        $fwrite(file, "%s[%0d] rise %0d\n", NAME, index, rose[index]);
        $fwrite(file, "%s[%0d] fall %0d\n", NAME, index, fell[index]);
      end
      $fflush(file);
    end
  end

endmodule
