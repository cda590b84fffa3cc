// =============================================================================
// hd_tb_report.svh
// Error counting and the pass or fail line
// =============================================================================

class hd_tb_report;
  static int    errors = 0;
  static int    known = 0;
  static string first_error = "";
  static bit    stop_on_error = 1;
  static bit    verbose = 0;

  static function void error(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
    $fflush();
    if (errors == 1) first_error = message;
    if (stop_on_error) begin
      $display("TEST FAILED: %s", message);
      $fatal(1, "%s", message);
    end
  endfunction

  // A failed requirement figure is counted without ending the run, so the
  // later checks of the same job still report.
  static function void late_error(string message);
    errors++;
    $display("[%0t] ERROR %s", $time, message);
    $fflush();
    if (errors == 1) first_error = message;
  endfunction

  // A check that could not run, reported with its case so it is never lost
  static function void known_issue(string message);
    known++;
    $display("[%0t] KNOWN ISSUE %s", $time, message);
    error(message);
  endfunction

  static function void info(string message);
    $display("[%0t] %s", $time, message);
    $fflush();
  endfunction

  static function void debug(string message);
    if (verbose) $display("[%0t] %s", $time, message);
  endfunction

  static function void finish();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1, "test failed");
    end
  endfunction
endclass
