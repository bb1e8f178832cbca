// Test log

class blh_top_log;
  static int unsigned errors;
  static string context_name = "top";
  static int unsigned quiet_after = 40;

  static function void error(string message);
    errors++;
    if (errors <= quiet_after) $display("%t ERROR %s: %s", $realtime, context_name, message);
    if (errors == quiet_after)
      $display("%t ERROR %s: further errors not printed", $realtime, context_name);
  endfunction

  static function void info(string message);
    $display("%t %s: %s", $realtime, context_name, message);
  endfunction

  // Compare two values and report a difference
  static function void check(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) error($sformatf("%s is %0h, expected %0h", what, seen, expected));
  endfunction
endclass
