// Return to mission mode proof

module blh_formal_release
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic phase_ref,
    `include "blh_formal_slice_inputs.svh"
);

  typedef enum logic [2:0] {
    HANDSHAKE_NONE      = 3'd0,
    HANDSHAKE_REQUESTED = 3'd1,
    HANDSHAKE_DONE_HIGH = 3'd2,
    HANDSHAKE_REQ_LOW   = 3'd3,
    HANDSHAKE_COMPLETE  = 3'd4
  } handshake_e;

  localparam int unsigned RELEASE_AGE_W = $clog2(SLICE_FREEZE_TRAIL + 1);

  logic slice_freeze;
  handshake_e handshake_q;
  handshake_e handshake_d;
  logic clamp_q;
  logic freeze_q;
  logic frozen_in_run_q;
  logic clamp_release;
  logic slice_por_n;
  logic slice_rst_n;
  logic slice_rst_n_q;
  logic [SLICE_FREEZE_LEAD:1] freeze_history_q;
  logic [RELEASE_AGE_W-1:0] release_age_q;
  logic [RELEASE_AGE_W-1:0] release_age;

  `include "blh_formal_slice_common.svh"
  `include "blh_formal_power_held.svh"
  `include "blh_formal_reset_handshake.svh"

  // Judge the freeze where the guard sees it, behind the slice's boundary flop
  assign slice_freeze = dut.slice.guard_freeze_q;

  // Follow the reset handshake at the ports since scan_en was last high
  always_comb begin
    handshake_d = handshake_q;
    if (part_scan_en) begin
      handshake_d = HANDSHAKE_NONE;
    end else if (part_reset_req && !reset_req_q) begin
      handshake_d = part_reset_done ? HANDSHAKE_NONE : HANDSHAKE_REQUESTED;
    end else begin
      case (handshake_q)
        HANDSHAKE_REQUESTED: begin
          if (!part_reset_req) begin
            handshake_d = HANDSHAKE_NONE;
          end else if (part_reset_done) begin
            handshake_d = HANDSHAKE_DONE_HIGH;
          end
        end
        HANDSHAKE_DONE_HIGH: begin
          if (!part_reset_req) begin
            handshake_d = part_reset_done ? HANDSHAKE_REQ_LOW : HANDSHAKE_COMPLETE;
          end
        end
        HANDSHAKE_REQ_LOW: begin
          if (!part_reset_done) begin
            handshake_d = HANDSHAKE_COMPLETE;
          end
        end
        default: begin
          handshake_d = handshake_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      handshake_q <= HANDSHAKE_NONE;
      clamp_q <= 1'b0;
      freeze_q <= 1'b0;
      frozen_in_run_q <= 1'b0;
    end else begin
      handshake_q <= handshake_d;
      clamp_q <= part_clamp;
      freeze_q <= slice_freeze;
      if (!part_clamp) begin
        frozen_in_run_q <= 1'b0;
      end else if (slice_freeze && part_scan_en) begin
        frozen_in_run_q <= 1'b1;
      end
    end
  end

  assign clamp_release = clamp_q && !part_clamp;

  // Check every clamp release
  always_comb begin
    if (!init_q && clamp_release) begin
      assert (handshake_q == HANDSHAKE_COMPLETE);
      assert (!freeze_q);
    end
  end

  // Follow the slice's own resets and the freeze at its guard
  assign slice_por_n = dut.slice.slice_por_n;
  assign slice_rst_n = dut.slice.slice_rst_n;

  always_ff @(posedge clk) begin
    if (init_q) begin
      slice_rst_n_q <= 1'b0;
      freeze_history_q <= '0;
      release_age_q <= '1;
    end else begin
      slice_rst_n_q <= slice_rst_n;
      freeze_history_q <= {freeze_history_q[SLICE_FREEZE_LEAD-1:1], slice_freeze};
      release_age_q <= release_age + ((release_age != '1) ? 1'b1 : 1'b0);
    end
  end

  assign release_age = (slice_rst_n && !slice_rst_n_q) ? '0 : release_age_q;

  // Check the freeze margins at the slice flops. The guard stays frozen
  // through the warm reset, for SLICE_FREEZE_LEAD cycles before it and for
  // SLICE_FREEZE_TRAIL cycles from its release.
  always_comb begin
    if (!init_q && slice_por_n) begin
      if (!slice_rst_n) begin
        assert (slice_freeze);
      end
      if (slice_rst_n_q && !slice_rst_n) begin
        assert (freeze_history_q == '1);
      end
      if (slice_rst_n && int'(release_age) < int'(SLICE_FREEZE_TRAIL)) begin
        assert (slice_freeze);
      end
    end
  end

  // Show a release after a plain run and after a warm reset in mid-shift
  always_comb begin
    if (!init_q) begin
      cover (clamp_release && !frozen_in_run_q);
      cover (slice_freeze && part_scan_en);
      cover (clamp_release && frozen_in_run_q);
    end
  end

endmodule
