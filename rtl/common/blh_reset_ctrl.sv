// Warm reset sequencer

module blh_reset_ctrl #(
    parameter int unsigned FREEZE_LEAD  = 2,
    parameter int unsigned FREEZE_TRAIL = 4
) (
    input  logic clk,
    input  logic por_n,
    input  logic rst_n,
    output logic guard_freeze,
    output logic core_rst_n,
    output logic core_por_n
);

  localparam int unsigned COUNT_MAX = (FREEZE_LEAD > FREEZE_TRAIL) ? FREEZE_LEAD : FREEZE_TRAIL;
  localparam int unsigned COUNT_W = $clog2(COUNT_MAX + 1);
  localparam logic [COUNT_W-1:0] FREEZE_LEAD_LAST = COUNT_W'(FREEZE_LEAD - 1);
  localparam logic [COUNT_W-1:0] FREEZE_TRAIL_LAST = COUNT_W'(FREEZE_TRAIL - 1);

  // The freeze rises as the warm reset leaves its synchronizer, and the core
  // reset asserts FREEZE_LEAD cycles after the next one. The freeze stays up
  // FREEZE_TRAIL cycles after the core reset releases. A warm reset must
  // never let the partition guard sample outputs of logic that is clearing
  // asynchronously. Power-on reset starts in the hold state, so the guard is
  // frozen through the first core reset as well. Bit 0 of the state is
  // core_rst_n, and it and the freeze come straight from flops.
  typedef enum logic [2:0] {
    RESET_RUN    = 3'b001,
    RESET_FREEZE = 3'b011,
    RESET_HOLD   = 3'b010,
    RESET_THAW   = 3'b111
  } reset_state_e;

  // Reject a sequence without margins
  if (FREEZE_LEAD < 1 || FREEZE_TRAIL < 1) begin : g_margin_check
    $error("blh_reset_ctrl needs a freeze lead and trail of at least one cycle");
  end

  reset_state_e state_q;
  reset_state_e state_d;
  logic [COUNT_W-1:0] count_q;
  logic count_en;
  logic warm_rst_sync_n;
  logic freeze_hold;
  logic freeze_q;

  // Release the power-on reset of the central units through one
  // synchronizer. It releases two edges after por_n rises, one edge before
  // the core reset can, so a flop on it alone still sees its inputs held in
  // reset.
  blh_reset_sync u_por_sync (
      .clk        (clk),
      .async_rst_n(por_n),
      .sync_rst_n (core_por_n)
  );

  // Synchronize both edges of the warm reset
  blh_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_warm_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in(rst_n),
      .sync_out(warm_rst_sync_n)
  );

  // Freeze from the same synchronizer edge, held for the whole sequence.
  // The slice's boundary flop delays the freeze by a cycle, and this flop
  // wins that cycle back, so the guard holds its outputs as early as before.
  assign freeze_hold = (state_d != RESET_RUN);

  blh_sync_hold #(
      .RESET_VALUE(1'b1)
  ) u_freeze_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in(!rst_n),
      .hold    (freeze_hold),
      .sync_out(freeze_q)
  );

  // Step the sequence. A freeze, once started, always runs into the core
  // reset, so a short warm reset pulse is never lost. A warm reset seen while
  // thawing goes back through the freeze, so the core reset always follows
  // the synchronized assertion by the same lead.
  always_comb begin
    state_d = state_q;
    case (state_q)
      RESET_RUN: begin
        if (freeze_q) begin
          state_d = RESET_FREEZE;
        end
      end
      RESET_FREEZE: begin
        if (count_q == FREEZE_LEAD_LAST) begin
          state_d = RESET_HOLD;
        end
      end
      RESET_HOLD: begin
        if (warm_rst_sync_n) begin
          state_d = RESET_THAW;
        end
      end
      RESET_THAW: begin
        if (!warm_rst_sync_n) begin
          state_d = RESET_FREEZE;
        end else if (count_q == FREEZE_TRAIL_LAST) begin
          state_d = RESET_RUN;
        end
      end
      default: begin
        state_d = RESET_HOLD;
      end
    endcase
  end

  assign count_en = (state_q == RESET_FREEZE) || (state_q == RESET_THAW) || (state_d != state_q);

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      state_q <= RESET_HOLD;
    end else begin
      state_q <= state_d;
    end
  end

  // Count cycles in the freeze and thaw states
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= (state_d != state_q) ? '0 : count_q + 1'b1;
    end
  end

  assign guard_freeze = freeze_q;
  assign core_rst_n   = state_q[0];

endmodule
