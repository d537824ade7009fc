// ============================================================================
// lq_tb_log.svh : pass and fail accounting for every test
// ============================================================================

class lq_tb_log;
  static int unsigned errors;
  static int unsigned checks;
  static bit          finished;

  // Errors are counted and printed, and the run goes on to its summary.
  static function void error(string source, string text);
    errors++;
    $display("%%Error: [%0.3f ns] %s: %s", $realtime, source, text);
  endfunction

  static function void note(string source, string text);
    $display("[%0.3f ns] %s: %s", $realtime, source, text);
  endfunction

  // Counts the check so that a test which compared nothing cannot pass.
  static function bit check(bit ok, string source, string text);
    checks++;
    if (!ok) error(source, text);
    return ok;
  endfunction

  // Test plan cover point, one line of fixed form that the coverage report
  // counts. Print it only once the event has been seen.
  static function void reached(string name);
    $display("COVER %s", name);
  endfunction

  static function void finish();
    if (finished) return;
    finished = 1;
    $display("summary: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("TEST FAILED");
    $fatal(1, "TEST FAILED");
  endfunction
endclass
