// Slice testbench log

// Error count and messages shared by every testbench class
class blh_slice_log;
  static int unsigned errors = 0;
  static int unsigned quiet_after = 200;
  static longint now = 0;
  static string context_name = "";

  static function void error(string message);
    errors++;
    if (errors <= quiet_after) begin
      $display("[%0d] ERROR %s: %s", now, context_name, message);
    end else if (errors == quiet_after + 1) begin
      $display("[%0d] ERROR %s: further errors not printed", now, context_name);
    end
  endfunction

  static function void info(string message);
    $display("[%0d] %s", now, message);
  endfunction
endclass
