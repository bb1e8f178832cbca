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
  logic [WIDTH-1:0] new_rise;
  logic [WIDTH-1:0] new_fall;
  logic armed;

  // Write one line for each bit that changed direction for the first time
  function automatic void write_changes(logic [WIDTH-1:0] bits, string direction);
    for (int unsigned index = 0; index < WIDTH; index++) begin
      if (bits[index]) $fwrite(file, "%s[%0d] %s 1\n", NAME, index, direction);
    end
  endfunction

  // Arm one picosecond in, after the testbench drives its first values, and list every bit
  // as not yet toggled
  initial begin
    rose  = '0;
    fell  = '0;
    armed = 1'b0;
    #1;
    previous = value;
    armed = 1'b1;
    if (file != 0) begin
      for (int unsigned index = 0; index < WIDTH; index++) begin
        $fwrite(file, "%s[%0d] rise 0\n%s[%0d] fall 0\n", NAME, index, NAME, index);
      end
    end
  end

  // Record the bits that rose or fell. The record is appended as it grows, because a run that
  // ends on $fatal runs no final block.
  always @(value) begin
    if (armed) begin
      new_rise = value & ~previous & ~rose;
      new_fall = previous & ~value & ~fell;
      previous = value;
      if ((new_rise | new_fall) != '0) begin
        rose |= new_rise;
        fell |= new_fall;
        if (file != 0) begin
          write_changes(new_rise, "rise");
          write_changes(new_fall, "fall");
        end
      end
    end
  end

endmodule
