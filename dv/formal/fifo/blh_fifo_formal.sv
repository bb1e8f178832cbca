// FIFO order proof

module blh_fifo_formal #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             track_select
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [WIDTH-1:0] word_t;

  logic push_ready;
  logic pop_valid;
  word_t pop_data;
  logic [COUNT_W-1:0] count;
  logic push_fire;
  logic pop_fire;
  logic tracking_q;
  word_t tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [PTR_W-1:0] tracked_slot;
  logic full_seen_q;

  blh_fifo #(
      .DEPTH (DEPTH),
      .data_t(word_t)
  ) u_fifo (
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

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  `include "blh_formal_reset_start.svh"

  // Follow one pushed word, chosen freely, and count the words ahead of it
  blh_formal_tracker #(
      .data_t (word_t),
      .COUNT_W(COUNT_W)
  ) tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_fire (push_fire),
      .pop_fire  (pop_fire),
      .select    (track_select),
      .push_data (push_data),
      .count     (count),
      .tracking_q(tracking_q),
      .tracked_q (tracked_data_q),
      .ahead_q   (ahead_q)
  );

  assign tracked_slot = u_fifo.read_ptr_q + PTR_W'(ahead_q);

  // Check order, loss, duplication and overflow
  always_comb begin
    if (rst_n) begin
      if (tracking_q && pop_fire && (ahead_q == '0)) begin
        assert (pop_data == tracked_data_q);
      end
      if (tracking_q) begin
        assert (ahead_q < count);
      end
      assert (int'(count) <= int'(DEPTH));
      assert (push_ready == (int'(count) < int'(DEPTH)));
      assert (pop_valid == (count != '0));
    end
  end

  // Check the state that makes the proof inductive
  always_comb begin
    if (rst_n) begin
      assert (PTR_W'(u_fifo.write_ptr_q - u_fifo.read_ptr_q) == PTR_W'(count));
      if (tracking_q) begin
        assert (u_fifo.storage_q[tracked_slot] == tracked_data_q);
      end
    end
  end

  // See a full FIFO refuse a push, then drain past the wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_seen_q <= 1'b0;
    end else if (push_valid && !push_ready) begin
      full_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (push_valid && !push_ready);
      cover (full_seen_q && tracking_q && pop_fire && (ahead_q == '0) && push_fire);
    end
  end

endmodule
