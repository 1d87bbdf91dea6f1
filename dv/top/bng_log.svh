// ============================================================================
// bng_log.svh : error count and messages of the testbench
// ============================================================================

class bng_log;

  static int errors;
  static int max_errors = 20;

  static function void error(string text);
    errors++;
    $display("%0t ERROR %s", $time, text);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  static function void note(string text);
    $display("%0t %s", $time, text);
  endfunction

endclass
