// Bound into every testbench of the coverage build only. The coverage simulator
// reports failures of concurrent checker properties whose antecedent is false by
// its own values, so its asserts are turned off there and its covers stay on.
// The assertions are checked by make test in the simulator of record.
module bd_cov_assert_off;
  // off, concurrent, assert directives (the coverage simulator takes literals only)
  initial $assertcontrol(4, 1, 1);
endmodule

bind tb bd_cov_assert_off u_cov_assert_off ();
