// vtm_tb_report: error and information messages of the environment. Every check reports
// through error(); the test passes only with zero errors and a non-zero number of checks.
class vtm_tb_report;
  static int unsigned errors = 0;
  static int unsigned checks = 0;
  static int unsigned max_printed = 40;
  static bit verbose = 0;

  static function void error(string msg);
    errors++;
    if (errors <= max_printed) $display("[%0t] ERROR: %s", $time, msg);
    if (errors == max_printed) $display("[%0t] ERROR: further errors not printed", $time);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[%0t] %s", $time, msg);
  endfunction

  // One comparison: counts it, reports a mismatch.
  static function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction
endclass
