// Diagnosis and fail-log tests, included in blh_top_tests

// Run the test named by +TEST when it belongs here
task dispatch_diag(output bit handled);
  handled = 1;
  case (name)
    default: handled = 0;
  endcase
endtask
