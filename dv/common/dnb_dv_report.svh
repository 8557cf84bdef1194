// Check and error counter of the self-checking tests (part of dnb_dv_pkg).
// Each test bench instance owns one report; the counts are also summed over all instances, and
// final_report() prints the totals and "TEST PASSED" only when no check failed and at least one
// check ran, otherwise "TEST FAILED" followed by $fatal. Errors are printed with an "ERROR"
// prefix; the first MAX_PRINTED errors of an instance are printed, every one with +report_all
// (a known-issue run, whose verdict needs every error line).
class dnb_dv_report;
  localparam int unsigned MAX_PRINTED = 20;

  static int unsigned total_checks = 0;
  static int unsigned total_errors = 0;

  string name;
  int unsigned checks;
  int unsigned errors;

  function new(string report_name);
    name   = report_name;
    checks = 0;
    errors = 0;
  endfunction

  // Count one check; print and count an error when cond is false.
  function void check(bit cond, string msg);
    checks++;
    total_checks++;
    if (!cond) error(msg);
  endfunction

  // Count an error that is not tied to a check (a protocol or model failure).
  function void error(string msg);
    errors++;
    total_errors++;
    if (errors <= MAX_PRINTED || $test$plusargs("report_all")) begin
      $display("ERROR [%s] @%0t: %s", name, $time, msg);
    end else if (errors == MAX_PRINTED + 1) begin
      $display("ERROR [%s]: further errors not printed", name);
    end
  endfunction

  function void info(string msg);
    $display("INFO  [%s] @%0t: %s", name, $time, msg);
  endfunction

  function void summary();
    $display("SUMMARY [%s] checks=%0d errors=%0d", name, checks, errors);
  endfunction

  // Print the totals over every instance and end the test with its verdict.
  static function void final_report(string test);
    $display("SUMMARY %s total checks=%0d errors=%0d", test, total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s: %0d errors in %0d checks", test, total_errors, total_checks);
    end
  endfunction

  // Fail the test at once (used by the watchdog and by fatal model errors).
  static function void abort(string test, string msg);
    $display("ERROR %s: %s", test, msg);
    $display("SUMMARY %s total checks=%0d errors=%0d", test, total_checks, total_errors + 1);
    $display("TEST FAILED");
    $fatal(1, "%s: %s", test, msg);
  endfunction
endclass
