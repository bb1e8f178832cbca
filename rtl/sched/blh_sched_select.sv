// Scheduler candidate selection

module blh_sched_select #(
    parameter int unsigned N = 4,
    parameter int unsigned KEY_W = 5
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [N-1:0]            candidate_valid,
    input  logic [N-1:0]            candidate_fit,
    input  logic [N-1:0][KEY_W-1:0] candidate_key,
    input  logic                    advance,
    output logic                    pick_valid_q,
    output logic [N-1:0]            pick_q
);

  localparam int unsigned LEVELS = 2 ** KEY_W;

  logic [LEVELS-1:0] level_hit;
  logic [KEY_W-1:0] top_key;
  logic [N-1:0] top_mask;
  logic [N-1:0] top_mask_q;
  logic [N-1:0] above_last_q;
  logic [N-1:0] above_last;
  logic [N-1:0] above_pick;
  logic [N-1:0] above_pick_q;
  logic advance_q;
  logic [N-1:0] eligible;
  logic [N-1:0] masked;
  logic [N-1:0] first_masked;
  logic [N-1:0] first_any;
  logic [N-1:0] pick_d;

  // Mark every key level that has a candidate
  always_comb begin
    level_hit = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned index = 0; index < N; index++) begin
        if (candidate_valid[index] && (candidate_key[index] == KEY_W'(level))) begin
          level_hit[level] = 1'b1;
        end
      end
    end
  end

  // Find the highest level in use
  always_comb begin
    top_key = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (level_hit[level]) begin
        top_key = KEY_W'(level);
      end
    end
  end

  // Keep the candidates at that level
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      top_mask[index] = candidate_valid[index] && (candidate_key[index] == top_key);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_mask_q <= '0;
    end else begin
      top_mask_q <= top_mask;
    end
  end

  // Round-robin among equals that fit, starting above the last one taken.
  // When none fits the pick still names one, which then blocks lower keys.
  assign eligible = ((top_mask_q & candidate_fit) != '0) ? (top_mask_q & candidate_fit) : top_mask_q;
  assign masked = eligible & above_last;

  always_comb begin
    first_masked = '0;
    first_any = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (masked[index]) begin
        first_masked = '0;
        first_masked[index] = 1'b1;
      end
      if (eligible[index]) begin
        first_any = '0;
        first_any[index] = 1'b1;
      end
    end
  end

  assign pick_d = (masked != '0) ? first_masked : first_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      pick_q <= pick_d;
      pick_valid_q <= (top_mask_q != '0);
    end
  end

  // Move the pointer past the pick that was taken. The advance settles late
  // in its cycle, so it drives only flops and their enables, and the pointer
  // takes the advance and the mask one cycle later through a bypass.
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      above_pick[index] = (pick_q & ((N'(1) << index) - N'(1))) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= advance;
    end
  end

  // Load the mask above the pick only when the selector advances
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_pick_q <= '0;
    end else if (advance) begin
      above_pick_q <= above_pick;
    end
  end

  assign above_last = advance_q ? above_pick_q : above_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last_q <= '0;
    end else if (advance_q) begin
      above_last_q <= above_pick_q;
    end
  end

endmodule
