// Scheduler reference model alone, for the unit test

package blh_sched_model_pkg;

  `include "blh_sched_model.svh"

endpackage
