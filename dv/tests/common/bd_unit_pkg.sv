package bd_unit_pkg;

  localparam int ERROR_LIMIT = 20;

  int errors = 0;

  function automatic void fail(input string what);
    errors++;
    $display("FAIL: %0t %s", $time, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "too many errors");
  endfunction

  // the last line of every test
  function automatic void finish(input string test, input string result = "");
    string detail;
    detail = (result == "") ? "" : {", ", result};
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
