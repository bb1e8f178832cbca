// Warm reset sequencer testbench lane

module blh_reset_ctrl_lane
  import blh_pkg::*;
#(
    parameter int unsigned STAGES = 1,
    parameter int unsigned FREEZE_LEAD = 3,
    parameter int unsigned FREEZE_TRAIL = 4
) (
    input  logic clk,
    input  logic por_n,
    input  logic rst_n,
    input  logic finish,
    output int   errors,
    output int   warm_resets,
    output int   reassert_in_trail,
    output int   pulses_in_lead,
    output int   por_releases,
    output int   slice_resets,
    output int   slice_releases,
    output int   slice_lead_min,
    output int   slice_trail_min
);

  logic guard_freeze;
  logic core_rst_n;
  logic core_por_n;

  // Reference state
  logic model_sync_first;
  logic model_sync_last;
  logic model_core_rst_n;
  logic model_freeze;
  logic model_leading;
  logic model_thawing;
  logic model_valid = 1'b0;
  int unsigned model_por_edges;
  int unsigned model_lead;
  int unsigned model_trail;

  // Freeze and reset as a slice and Access see them
  logic [STAGES-1:0] reach_freeze_q;
  logic [STAGES-1:0] access_reach_freeze_q;
  logic slice_freeze_q;
  logic access_freeze_q;
  logic [RESET_SYNC_STAGES-1:0] slice_por_sync_q;
  logic [RESET_SYNC_STAGES-1:0] slice_warm_sync_q;
  logic slice_por_n;
  logic slice_rst_n;
  logic slice_warm_seen;
  int frozen_cycles;
  int trail_left;
  int trail_cycles;
  bit trail_open;

  blh_reset_ctrl #(
      .FREEZE_LEAD (FREEZE_LEAD),
      .FREEZE_TRAIL(FREEZE_TRAIL)
  ) dut (
      .clk         (clk),
      .por_n       (por_n),
      .rst_n       (rst_n),
      .guard_freeze(guard_freeze),
      .core_rst_n  (core_rst_n),
      .core_por_n  (core_por_n)
  );

  initial begin
    errors = 0;
    warm_resets = 0;
    reassert_in_trail = 0;
    pulses_in_lead = 0;
    por_releases = 0;
    slice_resets = 0;
    slice_releases = 0;
    slice_lead_min = 1000;
    slice_trail_min = 1000;
  end

  // Step the reference at every edge. The freeze follows the first
  // synchronizer stage and is held for the whole sequence, and the lead
  // counts from the cycle after the freeze.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      model_sync_first = 1'b0;
      model_sync_last = 1'b0;
      model_core_rst_n = 1'b0;
      model_freeze = 1'b1;
      model_leading = 1'b0;
      model_thawing = 1'b0;
      model_lead = 0;
      model_trail = 0;
      model_valid = 1'b1;
    end else begin
      if (!model_core_rst_n) begin
        if (model_sync_last) begin
          model_core_rst_n = 1'b1;
          model_thawing = 1'b1;
          model_trail = 0;
        end
      end else if (model_leading) begin
        model_lead++;
        if (model_lead == FREEZE_LEAD) begin
          model_core_rst_n = 1'b0;
          model_leading = 1'b0;
          warm_resets++;
        end
      end else if (model_thawing) begin
        if (!model_sync_last) begin
          model_thawing = 1'b0;
          model_leading = 1'b1;
          model_lead = 0;
          reassert_in_trail++;
        end else begin
          model_trail++;
          if (model_trail == FREEZE_TRAIL) model_thawing = 1'b0;
        end
      end else if (model_freeze) begin
        model_leading = 1'b1;
        model_lead = 0;
      end
      model_freeze = model_leading || model_thawing || !model_core_rst_n || !model_sync_first;
      model_sync_last = model_sync_first;
      model_sync_first = rst_n;
    end
  end

  // Count the edges since por_n rose. The central power-on reset releases
  // after the second.
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      model_por_edges = 0;
    end else if (model_por_edges < 2) begin
      model_por_edges++;
      if (model_por_edges == 2) por_releases++;
    end
  end

  // Count the warm resets that begin while the core reset is still ahead
  always @(negedge rst_n) begin
    if (model_leading) pulses_in_lead++;
  end

  // Carry the freeze through the reach stages, set on the central power-on
  // reset, into the slice's boundary flop and into Access's freeze flop
  always @(posedge clk or negedge core_por_n) begin
    if (!core_por_n) begin
      reach_freeze_q <= '1;
      access_reach_freeze_q <= '1;
      access_freeze_q <= 1'b1;
    end else begin
      reach_freeze_q <= STAGES'({reach_freeze_q, guard_freeze});
      access_reach_freeze_q <= STAGES'({access_reach_freeze_q, guard_freeze});
      access_freeze_q <= access_reach_freeze_q[STAGES-1];
    end
  end

  always @(posedge clk or negedge slice_por_n) begin
    if (!slice_por_n) begin
      slice_freeze_q <= 1'b1;
    end else begin
      slice_freeze_q <= reach_freeze_q[STAGES-1];
    end
  end

  // Synchronize both resets at the slice
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      slice_por_sync_q <= '0;
    end else begin
      slice_por_sync_q <= RESET_SYNC_STAGES'({slice_por_sync_q, 1'b1});
    end
  end

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slice_warm_sync_q <= '0;
    end else begin
      slice_warm_sync_q <= RESET_SYNC_STAGES'({slice_warm_sync_q, 1'b1});
    end
  end

  assign slice_por_n = slice_por_sync_q[RESET_SYNC_STAGES-1];
  assign slice_rst_n = slice_warm_sync_q[RESET_SYNC_STAGES-1];

  // Compare the controller with the reference halfway through each cycle
  always @(negedge clk) begin
    if (model_valid && (guard_freeze !== model_freeze || core_rst_n !== model_core_rst_n)) begin
      $display("ERROR at %0t, %0d stages: guard_freeze %b core_rst_n %b, expected %b %b", $time,
               STAGES, guard_freeze, core_rst_n, model_freeze, model_core_rst_n);
      errors++;
    end
    if (model_valid && core_por_n !== (por_n && model_por_edges == 2)) begin
      $display("ERROR at %0t, %0d stages: core_por_n %b after %0d edges with por_n %b", $time,
               STAGES, core_por_n, model_por_edges, por_n);
      errors++;
    end
  end

  // Measure the margins at the slice flops: frozen whenever the slice is in
  // warm reset, SLICE_FREEZE_LEAD frozen cycles before its reset and
  // SLICE_FREEZE_TRAIL after its release. Access must freeze and thaw with
  // the slice and stay frozen while the core reset is asserted.
  always @(negedge clk) begin
    if (!model_valid || !slice_por_n) begin
      slice_warm_seen = 1'b1;
      frozen_cycles = 0;
      trail_left = 0;
      trail_open = 1'b0;
    end else begin
      if (!slice_rst_n && !slice_freeze_q) begin
        $display("ERROR at %0t, %0d stages: slice in warm reset with its guard thawed", $time,
                 STAGES);
        errors++;
      end
      if (!slice_rst_n && !slice_warm_seen) begin
        slice_resets++;
        if (frozen_cycles < slice_lead_min) slice_lead_min = frozen_cycles;
        if (frozen_cycles < int'(SLICE_FREEZE_LEAD)) begin
          $display("ERROR at %0t, %0d stages: slice frozen %0d cycles before its reset, %0d needed",
                   $time, STAGES, frozen_cycles, SLICE_FREEZE_LEAD);
          errors++;
        end
      end
      if (slice_rst_n && slice_warm_seen) begin
        trail_left   = SLICE_FREEZE_TRAIL;
        trail_cycles = 0;
        trail_open   = 1'b1;
      end
      if (trail_left > 0) begin
        if (!slice_freeze_q) begin
          $display(
              "ERROR at %0t, %0d stages: slice thawed %0d cycles after its release, %0d needed",
              $time, STAGES, trail_cycles, SLICE_FREEZE_TRAIL);
          errors++;
        end
        trail_left--;
      end
      if (trail_open) begin
        if (!slice_rst_n) begin
          trail_open = 1'b0;
        end else if (!slice_freeze_q) begin
          slice_releases++;
          if (trail_cycles < slice_trail_min) slice_trail_min = trail_cycles;
          trail_open = 1'b0;
        end else begin
          trail_cycles++;
        end
      end
      frozen_cycles   = slice_freeze_q ? frozen_cycles + 1 : 0;
      slice_warm_seen = !slice_rst_n;
    end
    if (model_valid && core_por_n && access_freeze_q !== slice_freeze_q) begin
      $display("ERROR at %0t, %0d stages: Access freeze %b, slice freeze %b", $time, STAGES,
               access_freeze_q, slice_freeze_q);
      errors++;
    end
    if (model_valid && core_por_n && !core_rst_n && !access_freeze_q) begin
      $display("ERROR at %0t, %0d stages: Access in reset with its freeze low", $time, STAGES);
      errors++;
    end
  end

  // Check the core reset and the freeze one step after power-on reset asserts
  always @(negedge por_n) begin
    #1;
    if (guard_freeze !== 1'b1 || core_rst_n !== 1'b0 || core_por_n !== 1'b0) begin
      $display("ERROR at %0t, %0d stages: por_n did not reset the core behind a freeze at once",
               $time, STAGES);
      errors++;
    end
  end

  // Judge the lane once the stimulus has stopped
  always @(posedge finish) begin
    $display(
        "%0d stages, lead %0d, trail %0d: %0d warm resets, %0d re-asserted in the trail, %0d pulses in the lead",
        STAGES, FREEZE_LEAD, FREEZE_TRAIL, warm_resets, reassert_in_trail, pulses_in_lead);
    $display("  at the slice: %0d resets, least lead %0d, %0d thaws, least trail %0d",
             slice_resets, slice_lead_min, slice_releases, slice_trail_min);
    if (warm_resets < 1000 || reassert_in_trail == 0 || pulses_in_lead == 0 || por_releases <= 1 ||
        slice_resets < 1000 || slice_releases < 1000) begin
      $display("ERROR %0d stages: stimulus missed a sequence corner", STAGES);
      errors++;
    end
    if (!core_rst_n || guard_freeze || !core_por_n || !slice_rst_n || slice_freeze_q) begin
      $display("ERROR %0d stages: sequencer did not return to run", STAGES);
      errors++;
    end
  end

endmodule
