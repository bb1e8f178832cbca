// Synchronous FIFO in flops

module blh_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0]
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push_valid,
    output logic                        push_ready,
    input  data_t                       push_data,
    output logic                        pop_valid,
    input  logic                        pop_ready,
    output data_t                       pop_data,
    output logic  [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  data_t storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push_fire;
  logic pop_fire;

  // Reject depths the pointers cannot wrap
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("blh_fifo depth must be a power of two of at least 2, got %0d", DEPTH);
  end

  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Entries hold data only, so they have no reset
  always_ff @(posedge clk) begin
    if (push_fire) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = storage_q[read_ptr_q];
  assign count = count_q;

endmodule
