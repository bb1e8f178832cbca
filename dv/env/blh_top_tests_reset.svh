// Reset tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_reset(output bit handled);
  handled = 1;
  case (name)
    default: handled = 0;
  endcase
endtask
