// tb_log: error accounting of the top-level bench. Every check reports through error();
// the test ends with one TEST PASSED / TEST FAILED line (finish()). After MAX_ERRORS errors
// the run stops early so that a broken build does not flood the log.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
import "DPI-C" function void tb_coverage_file(input string name);

class tb_log;
  static int unsigned errors = 0;
  static string first_error = "";
  static int unsigned max_errors = 20;
  static bit verbose = 0;

  static function void error(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $display("ERROR @%0t: %s", $time, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  static function void info(string msg);
    $display("INFO @%0t: %s", $time, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("DEBUG @%0t: %s", $time, msg);
  endfunction

  // Ends the simulation with the single result line.
  static function void finish(string why_not_run = "");
    if (why_not_run != "") begin
      $display("TEST FAILED: %s", why_not_run);
      $fatal(1, "test failed");
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
      $fatal(1, "test failed");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  endfunction
endclass : tb_log
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
