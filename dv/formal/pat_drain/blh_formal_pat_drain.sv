// Pattern sequencer drain proof on the slice

module blh_formal_pat_drain
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    `include "blh_formal_slice_inputs.svh"
);

  // Pattern sequencer state codes as numbered in blh_pat_seq
  localparam logic [3:0] PAT_NORMAL_DRAIN = 4'd3;
  localparam logic [3:0] PAT_RERUN_DRAIN = 4'd6;

  logic [3:0] pat_state;
  logic result_valid;
  logic drain_ready;
  logic draining;
  logic drained;

  `include "blh_formal_phase_ref.svh"
  `include "blh_formal_slice_common.svh"
  `include "blh_formal_power_held.svh"

  assign pat_state = dut.slice.pat_seq.state_q;
  assign result_valid = dut.slice.pat_seq.misr_seq_result_valid;
  assign drained = dut.slice.pat_seq.drained;

  // Drain condition without its result-valid term
  assign drain_ready = (dut.slice.pat_seq.settle_q == dut.slice.pat_seq.SETTLE_CYCLES)
      && (dut.slice.pat_seq.results_q == dut.slice.pat_seq.results_expected)
      && !dut.slice.pat_seq.record_head_valid && (dut.slice.pat_seq.record_reserved_q == '0)
      && dut.slice.pat_seq.record_credit_q;

  assign draining = (pat_state == PAT_NORMAL_DRAIN) || (pat_state == PAT_RERUN_DRAIN);

  // No MISR result is in its output stage once the rest of the drain holds
  always_comb begin
    if (!init_q) begin
      assert (!(drain_ready && result_valid));
    end
  end

  // Show both drains completing, and a result in the drain state
  always_comb begin
    if (!init_q) begin
      cover (pat_state == PAT_NORMAL_DRAIN && drained);
      cover (pat_state == PAT_RERUN_DRAIN && drained);
      cover (draining && result_valid);
    end
  end

endmodule
