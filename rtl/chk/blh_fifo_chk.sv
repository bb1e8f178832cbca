// FIFO checker

module blh_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic reset_active;
  logic push_fire;
  logic pop_fire;
  logic [WIDTH-1:0] model_q[DEPTH];
  logic [PTR_W-1:0] model_head_q;
  logic [PTR_W-1:0] model_tail_q;
  int unsigned model_count_q;

  // Sample the reset through a net of its own, so lint does not take the
  // checker for a synchronous user of the block's asynchronous reset.
  assign reset_active = !rst_n;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  // Keep a reference copy of the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= 0;
    end else begin
      if (push_fire) begin
        model_tail_q <= model_tail_q + 1'b1;
      end
      if (pop_fire) begin
        model_head_q <= model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + (push_fire ? 1 : 0) - (pop_fire ? 1 : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      model_q[model_tail_q] <= push_data;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (reset_active);

  // Occupancy limits
  count_in_range :
  assert property (int'(count) <= int'(DEPTH));

  full_refuses_push :
  assert property (int'(count) == int'(DEPTH) |-> !push_ready);

  room_accepts_push :
  assert property (int'(count) < int'(DEPTH) |-> push_ready);

  empty_offers_nothing :
  assert property (count == '0 |-> !pop_valid);

  data_offered_when_held :
  assert property (count != '0 |-> pop_valid);

  // Occupancy follows the handshakes
  count_rises_on_push :
  assert property (push_fire && !pop_fire |=> count == $past(count) + 1'b1);

  count_falls_on_pop :
  assert property (pop_fire && !push_fire |=> count == $past(count) - 1'b1);

  count_holds_otherwise :
  assert property (push_fire == pop_fire |=> $stable(count));

  // Words leave in push order, none lost or repeated
  count_matches_model :
  assert property (int'(count) == model_count_q);

  head_matches_model :
  assert property (pop_valid |-> pop_data == model_q[model_head_q]);

  // Head stays put until taken
  head_stable_until_pop :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

  // Corners worth seeing
  full_push_refused :
  cover property (push_valid && !push_ready);

  push_and_pop_together :
  cover property (push_fire && pop_fire);

  pop_while_full :
  cover property (pop_fire && int'(count) == int'(DEPTH));

endmodule
