// Error count and first failure

class oui_log;

  static int    errors = 0;
  static int    max_print = 40;
  static string first_error = "";
  static int    verbose = 0;

  static function void error(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= max_print) $display("[%0t] ERROR %s", $time, msg);
    if (errors == max_print) $display("[%0t] further errors are counted, not printed", $time);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  static function void debug(string msg);
    if (verbose > 0) $display("[%0t] %s", $time, msg);
  endfunction

endclass
