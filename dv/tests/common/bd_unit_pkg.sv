package bd_unit_pkg;

  localparam int ERROR_LIMIT = 20;

  int errors = 0;
  int checks = 0;

  // 0 lets a test count every error and report them at the end
  int error_limit = ERROR_LIMIT;

  function automatic void fail(input string what);
    errors++;
    $display("FAIL: %0t %s", $time, what);
    if (error_limit > 0 && errors >= error_limit) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // an error that the test has already reported, or chose not to print
  function automatic void count_error();
    errors++;
    if (error_limit > 0 && errors >= error_limit) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // the last line of every test
  function automatic void finish(input string test, input string result = "");
    string detail;
    detail = (result == "") ? "" : {", ", result};
    if (checks != 0) detail = {detail, $sformatf(", %0d checks", checks)};
    if (errors != 0) $fatal(1, "FAIL: %s, %0d errors%s", test, errors, detail);
    $display("PASS: %s%s", test, detail);
    $finish;
  endfunction

  function automatic int urand(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic run_clock(ref logic clk);
    clk = 1'b0;
    forever #5 clk = !clk;
  endtask

endpackage
