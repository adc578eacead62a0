// Test log and error count

class cz_tb_log;
  static int unsigned errors;
  static int unsigned error_limit = 20;
  static string test_name = "unnamed";
  static longint unsigned cycle;
  static int unsigned seed = 1;

  // Time steps after each falling edge. The port loop drives at 0 and
  // samples at 1, then the completion poller, the test and a forked command
  // producer run in that order. Each thread waits for its own step, so that
  // the simulator never picks the order of threads that wake together.
  static const int unsigned POLL_STEP = 2;
  static const int unsigned TEST_STEP = 3;
  static const int unsigned SUBMIT_STEP = 4;

  static function void info(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
    $fflush();
  endfunction

  // Count the error and end the run once the limit is reached. A failing
  // test stops through $fatal so the runner sees a nonzero exit code.
  static function void error(string message);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, test_name, message);
    $fflush();
    if (errors >= error_limit) begin
      $display("FAIL %s: %0d errors, stopped at the error limit", test_name, errors);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  static function void fatal(string message);
    errors++;
    $display("[%0d] %s: ERROR %s", cycle, test_name, message);
    $display("FAIL %s: %0d errors", test_name, errors);
    $fflush();
    $fatal(1, "%s failed", test_name);
  endfunction

  // Print the closing line and stop with a failure code on any error
  static function void finish();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  // Draw in a statement of its own or under an if, never in the right
  // operand of && or || or in a branch of ?:, and draw into a variable of
  // its own rather than into one of several neighbouring fields of a struct.
  // Plain and coverage builds of Verilator 5.052 evaluate short-circuit
  // operands and merge neighbouring field assignments differently, so the
  // two builds would draw different streams.
  static function bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  static function int unsigned range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction
endclass
