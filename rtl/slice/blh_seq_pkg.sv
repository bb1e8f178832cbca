// Partition sequencer and guard types

package blh_seq_pkg;

  import blh_pkg::*;

  // Flags kept in the partition guard
  typedef struct packed {
    logic out_of_service;
    logic faulted;
    blh_result_e fault_code;
  } blh_guard_flags_t;

  // Guard contents as read back by the sequencer
  typedef struct packed {
    blh_guard_flags_t flags;
    blh_part_ctrl_t   ctrl;
  } blh_guard_state_t;

  // Sequencer part of the slice status
  typedef struct packed {
    logic busy;
    logic out_of_service;
    logic guarded;
    logic recovering;
    logic faulted;
    blh_slice_done_t done;
  } blh_seq_status_t;

endpackage
