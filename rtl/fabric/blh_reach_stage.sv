// Fabric reach stages

module blh_reach_stage
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic            clk,
    input  logic            por_n,
    input  logic            rst_n,
    input  blh_slice_down_t fabric_reach_down,
    output blh_slice_down_t reach_slice_down,
    input  blh_snap_word_t  fabric_reach_snap_word,
    output blh_snap_word_t  reach_slice_snap_word,
    input  blh_glb_cfg_t    fabric_reach_glb_cfg,
    output blh_glb_cfg_t    reach_slice_glb_cfg,
    input  logic            fabric_reach_phase_ref,
    output logic            reach_slice_phase_ref,
    input  logic            reset_reach_guard_freeze,
    output logic            reach_slice_guard_freeze,
    input  blh_slice_up_t   slice_reach_up,
    output blh_slice_up_t   reach_fabric_up
);

  // Stage the down buses
  blh_pipe #(
      .STAGES(FABRIC_STAGES),
      .data_t(blh_slice_down_t)
  ) u_down_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (fabric_reach_down),
      .pipe_out(reach_slice_down)
  );

  blh_pipe #(
      .STAGES(FABRIC_STAGES),
      .data_t(blh_snap_word_t)
  ) u_snap_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (fabric_reach_snap_word),
      .pipe_out(reach_slice_snap_word)
  );

  blh_pipe #(
      .STAGES(FABRIC_STAGES),
      .data_t(blh_glb_cfg_t)
  ) u_glb_cfg_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (fabric_reach_glb_cfg),
      .pipe_out(reach_slice_glb_cfg)
  );

  blh_pipe #(
      .STAGES(FABRIC_STAGES),
      .data_t(logic)
  ) u_phase_ref_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (fabric_reach_phase_ref),
      .pipe_out(reach_slice_phase_ref)
  );

  // Stage the freeze on power-on reset only, each stage resetting to frozen,
  // so a warm reset never thaws a guard that it is meant to freeze
  blh_pipe #(
      .STAGES     (FABRIC_STAGES),
      .data_t     (logic),
      .RESET_VALUE(1'b1)
  ) u_freeze_pipe (
      .clk     (clk),
      .rst_n   (por_n),
      .pipe_in (reset_reach_guard_freeze),
      .pipe_out(reach_slice_guard_freeze)
  );

  // Stage the up bus. Each stage resets to guarded and recovering, so the
  // scheduler never takes a slice as free from a stage that a warm reset
  // cleared.
  blh_pipe #(
      .STAGES     (FABRIC_STAGES),
      .data_t     (blh_slice_up_t),
      .RESET_VALUE(SLICE_UP_RESET)
  ) u_up_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (slice_reach_up),
      .pipe_out(reach_fabric_up)
  );

endmodule
