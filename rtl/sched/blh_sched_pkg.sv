// Scheduler definitions

package blh_sched_pkg;

  import blh_pkg::*;

  // Request classes, best first
  localparam int unsigned CLASS_W = 2;
  localparam logic [CLASS_W-1:0] CLASS_SM = 2'd0;
  localparam logic [CLASS_W-1:0] CLASS_SW = 2'd1;
  localparam logic [CLASS_W-1:0] CLASS_TIMER = 2'd2;

  // Selection key: class rank, priority, resume flag
  localparam int unsigned KEY_W = CLASS_W + PRIO_W + 1;

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_REQUEST,
    SNAP_WAIT,
    SNAP_FINISH
  } snap_state_e;

  localparam int unsigned HOLD_COUNT_W = 32;

  // Stopped status is trusted only once it reflects the latest hold or resume.
  // The two extra cycles cover the slice's latency from its hold input to its stopped flag.
  localparam int unsigned SETTLE_CYCLES = CENTRAL_ROUND_TRIP + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Slice status is trusted only once it has come back after the warm reset.
  // The two extra cycles cover a slice whose reset synchronizer releases after ours.
  localparam int unsigned STATUS_WAIT_CYCLES = CENTRAL_ROUND_TRIP + 2;
  localparam int unsigned STATUS_WAIT_W = $clog2(STATUS_WAIT_CYCLES + 1);

  // A fault report reaches Diag through its end input flop, fills its slot in
  // the cycle of sm_done and comes back through ours
  localparam int unsigned REPORT_LAG = 2 * UNIT_PORT_STAGES + 1;

endpackage
