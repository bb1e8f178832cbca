// Top-level testbench environment

package blh_top_env_pkg;

  import blh_build_pkg::*;
  import blh_tb_part_pkg::*;
  import blh_model_pkg::*;

  // remote_bitbang server in blh_rbb_server.c
  localparam int RBB_IDLE = 0;
  localparam int RBB_PINS = 1;
  localparam int RBB_READ = 2;
  localparam int RBB_QUIT = 3;

  import "DPI-C" function int blh_rbb_open(input int port);
  import "DPI-C" function int blh_rbb_step(
    input  int tdo,
    input  int timeout_ms,
    output int tck,
    output int tms,
    output int tdi,
    output int trst_n
  );
  import "DPI-C" function void blh_rbb_close();

  `include "blh_top_log.svh"
  `include "blh_top_regs.svh"
  `include "blh_apb_agent.svh"
  `include "blh_tap_agent.svh"
  `include "blh_sm_agent.svh"
  `include "blh_ate_agent.svh"
  `include "blh_top_scoreboard.svh"
  `include "blh_top_run.svh"
  `include "blh_top_rand_cfg.svh"
  `include "blh_sample_capture_model.svh"
  `include "blh_top_env.svh"
  `include "blh_top_tests.svh"

endpackage
