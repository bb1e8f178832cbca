// FIFO unit testbench lane

module blh_fifo_lane #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   errors,
    output int   pops,
    output int   full_cycles,
    output int   empty_cycles
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 200;

  logic push_valid;
  logic push_ready;
  data_t push_data;
  logic pop_valid;
  logic pop_ready;
  data_t pop_data;
  logic [COUNT_W-1:0] count;
  data_t model[$];
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned phase_cycle;

  blh_fifo #(
      .DEPTH (DEPTH),
      .data_t(data_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // Make a random word of any width
  function automatic data_t random_word();
    logic [$bits(data_t)-1:0] bits;
    for (int unsigned bit_index = 0; bit_index < $bits(data_t); bit_index++) begin
      bits[bit_index] = 1'($urandom);
    end
    return data_t'(bits);
  endfunction

  // Pick new push and pop rates every phase, so each lane fills and drains
  initial begin
    push_percent = 50;
    pop_percent  = 50;
    phase_cycle  = 0;
  end

  always @(posedge clk) begin
    phase_cycle <= (phase_cycle + 1) % PHASE_CYCLES;
    if (phase_cycle == 0) begin
      push_percent <= 10 + 40 * $urandom_range(2);
      pop_percent  <= 10 + 40 * $urandom_range(2);
    end
  end

  // Drive new stimulus after each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !run) begin
      push_valid <= 1'b0;
      pop_ready  <= 1'b0;
      push_data  <= random_word();
    end else begin
      // Hold an offered word until it is taken, as a real source would
      if (!push_valid || push_ready) begin
        push_valid <= ($urandom_range(99) < push_percent);
        push_data  <= random_word();
      end
      pop_ready <= ($urandom_range(99) < pop_percent);
    end
  end

  // Check against the queue before the edge that moves data
  initial begin
    errors = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (int'(count) != model.size()) begin
        $display("ERROR depth %0d: count %0d, model holds %0d", DEPTH, count, model.size());
        errors++;
      end
      if (push_ready != (model.size() < DEPTH)) begin
        $display("ERROR depth %0d: push_ready %0b with %0d held", DEPTH, push_ready, model.size());
        errors++;
      end
      if (pop_valid != (model.size() > 0)) begin
        $display("ERROR depth %0d: pop_valid %0b with %0d held", DEPTH, pop_valid, model.size());
        errors++;
      end
      if (pop_valid && model.size() > 0 && pop_data != model[0]) begin
        $display("ERROR depth %0d: pop_data %h, expected %h", DEPTH, pop_data, model[0]);
        errors++;
      end
      if (model.size() == DEPTH) full_cycles++;
      if (model.size() == 0) empty_cycles++;

      // Apply this cycle's transfers to the model
      if (pop_valid && pop_ready && model.size() > 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
    end
  end

endmodule
