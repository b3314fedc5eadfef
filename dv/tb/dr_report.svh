// Error count and the closing verdict of a test
class dr_report;
  static int unsigned errors = 0;
  static int unsigned max_printed = 20;
  static bit finished = 0;

  static function void error(string message);
    errors++;
    if (errors <= max_printed) $display("ERROR %s", message);
    else if (errors == max_printed + 1) $display("ERROR further errors are counted, not printed");
  endfunction

  static function void info(string message);
    $display("INFO  %s", message);
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction

  static function void check_equal(logic [63:0] seen, logic [63:0] expected, string what);
    if (seen !== expected) error($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // Prints the verdict as the last PASS or FAIL line and ends the simulation
  static function void finish();
    if (finished) return;
    finished = 1;
    $display("%0d error(s)", errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  endfunction
endclass
