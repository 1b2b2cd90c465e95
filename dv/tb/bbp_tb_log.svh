// Check counting and reporting

class tb_log;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned fail_prints;
  static int unsigned max_fail_prints = 40;
  static string test_name = "";

  static function void note(string msg);
    $display("[%t] %s: %s", $realtime, test_name, msg);
    $fflush();
  endfunction

  static function void check(bit ok, string what);
    if (ok) begin
      passed++;
      return;
    end
    failed++;
    if (fail_prints < max_fail_prints) begin
      $display("[%t] %s: FAIL %s", $realtime, test_name, what);
    end else if (fail_prints == max_fail_prints) begin
      $display("[%t] %s: further failures are counted but not printed", $realtime, test_name);
    end
    fail_prints++;
    $fflush();
  endfunction

  static function void fail(string what);
    check(1'b0, what);
  endfunction

  static function void finish();
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction
endclass
