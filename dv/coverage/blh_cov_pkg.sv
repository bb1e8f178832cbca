// Coverage collector

package blh_cov_pkg;

  // Only the first instance of a covergroup reaches the coverage file, so
  // every covergroup has one instance, here, and the bound cover modules
  // sample it through the handle below.
  class blh_cov_collector;

    // One arc coverpoint of 256 bins per FSM, because larger bin arrays
    // count wrongly in this Verilator
    covergroup fsm_cg with function sample (
        bit [7:0] state_code, bit [3:0] fsm, bit [7:0] arc_code, bit arc
    );
      state_cp: coverpoint state_code iff (!arc) {bins state[] = {[0 : 255]};}
      arc0_cp: coverpoint arc_code iff (arc && fsm == 0) {bins arc[] = {[0 : 255]};}
      arc1_cp: coverpoint arc_code iff (arc && fsm == 1) {bins arc[] = {[0 : 255]};}
      arc2_cp: coverpoint arc_code iff (arc && fsm == 2) {bins arc[] = {[0 : 255]};}
      arc3_cp: coverpoint arc_code iff (arc && fsm == 3) {bins arc[] = {[0 : 255]};}
      arc4_cp: coverpoint arc_code iff (arc && fsm == 4) {bins arc[] = {[0 : 255]};}
      arc5_cp: coverpoint arc_code iff (arc && fsm == 5) {bins arc[] = {[0 : 255]};}
      arc6_cp: coverpoint arc_code iff (arc && fsm == 6) {bins arc[] = {[0 : 255]};}
      arc7_cp: coverpoint arc_code iff (arc && fsm == 7) {bins arc[] = {[0 : 255]};}
      arc8_cp: coverpoint arc_code iff (arc && fsm == 8) {bins arc[] = {[0 : 255]};}
      arc9_cp: coverpoint arc_code iff (arc && fsm == 9) {bins arc[] = {[0 : 255]};}
    endgroup

    covergroup abort_cg with function sample (bit [3:0] seq_state, bit [2:0] clk_state);
      abort_seq_cp: coverpoint seq_state {
        bins start = {0};
        bins idle = {1};
        bins quiesce_low = {2};
        bins quiesce = {3};
        bins clamp = {4};
        bins scan_entry = {5};
        bins test = {6};
        bins exit = {7};
        bins reset_raise = {8};
        bins reset_high = {9};
        bins reset_low = {10};
        bins release_clamp = {11};
        bins releasing = {12};
        bins done = {13};
        bins recovery = {14};
        bins faulted = {15};
      }
      abort_clk_cp: coverpoint clk_state {
        bins off = {0}; bins ready = {1}; bins shift = {2}; bins pre = {3}; bins capture = {4};
      }
    endgroup

    covergroup start_cg with function sample (
        bit [2:0] divider_m1, bit [3:0] dead_pre, bit [3:0] dead_post, bit [1:0] se_depth
    );
      divider_cp: coverpoint divider_m1 {bins divider_m1[] = {[0 : 7]};}
      dead_pre_cp: coverpoint dead_pre {bins zero = {0}; bins fifteen = {15};}
      dead_post_cp: coverpoint dead_post {bins zero = {0}; bins fifteen = {15};}
      se_depth_cp: coverpoint se_depth {bins depth[] = {[0 : 3]};}
    endgroup

    covergroup domain_cg with function sample (bit [2:0] pulses, bit [1:0] ratio);
      pulses_ratio_cp: coverpoint {
        pulses, ratio
      } {
        bins p1_r1 = {5'b001_00};
        bins p1_r2 = {5'b001_01};
        bins p1_r4 = {5'b001_10};
        bins p2_r1 = {5'b010_00};
        bins p2_r2 = {5'b010_01};
        bins p2_r4 = {5'b010_10};
        bins p3_r1 = {5'b011_00};
        bins p3_r2 = {5'b011_01};
        bins p3_r4 = {5'b011_10};
        bins p4_r1 = {5'b100_00};
        bins p4_r2 = {5'b100_01};
        bins p4_r4 = {5'b100_10};
      }
    endgroup

    covergroup result_cg with function sample (bit [3:0] result, bit fault);
      done_result_cp: coverpoint result iff (!fault) {
        bins pass = {0};
        bins fail = {1};
        bins aborted = {2};
        bins budget = {3};
        bins crc = {4};
        bins config_error = {5};
        bins quiesce_timeout = {6};
        bins reset_timeout = {7};
        bins recovered = {8};
        bins ack_stuck = {9};
      }
      fault_code_cp: coverpoint result iff (fault) {
        bins fail = {1};
        bins aborted = {2};
        bins budget = {3};
        bins crc = {4};
        bins config_error = {5};
        bins quiesce_timeout = {6};
        bins reset_timeout = {7};
        bins recovered = {8};
        bins ack_stuck = {9};
      }
    endgroup

    covergroup admit_cg with function sample (bit [1:0] source, bit [1:0] priority_level);
      source_priority_cp: coverpoint {
        source, priority_level
      } {
        bins safety_p0 = {4'h0};
        bins safety_p1 = {4'h1};
        bins safety_p2 = {4'h2};
        bins safety_p3 = {4'h3};
        bins software_p0 = {4'h4};
        bins software_p1 = {4'h5};
        bins software_p2 = {4'h6};
        bins software_p3 = {4'h7};
        bins timer_p0 = {4'h8};
        bins timer_p1 = {4'h9};
        bins timer_p2 = {4'hA};
        bins timer_p3 = {4'hB};
      }
    endgroup

    // Sampled once on construction. A testbench that binds no cover module
    // never constructs the collector, and its file then holds bins with
    // random counts, which the report drops unless this bin reads exactly 1.
    covergroup alive_cg with function sample (bit alive);
      alive_cp: coverpoint alive {bins constructed = {1};}
    endgroup

    function new();
      alive_cg = new();
      alive_cg.sample(1'b1);
      fsm_cg = new();
      abort_cg = new();
      start_cg = new();
      domain_cg = new();
      result_cg = new();
      admit_cg = new();
    endfunction

  endclass

  blh_cov_collector collector = new();

endpackage
