// Verdict shared by the Verilator testbenches
//
// A failed assertion reports through $error, which stops a Verilator run at the first one by default. A run
// given +verilator+error+limit+N goes on past them, so a testbench asks for the count before it passes.
// The Makefile compiles this package and otf_tb_verdict.cpp into every Verilator build, and the Icarus gate
// testbenches do not use it.

package otf_tb_verdict_pkg;

`ifdef VERILATOR
  import "DPI-C" function int otf_tb_error_count();
`endif

  // Failed assertions, $error and $stop messages of the run so far
  function automatic int failed_checks();
`ifdef VERILATOR
    return otf_tb_error_count();
`else
    return 0;
`endif
  endfunction

  // End a run whose own checks passed: TEST PASSED, or TEST FAILED when any assertion or $error fired
  task automatic pass(input string what = "");
    int failed;
    failed = failed_checks();
    if (failed == 0) begin
      if (what == "") $display("TEST PASSED");
      else $display("TEST PASSED: %s", what);
      $finish;
    end else begin
      $display("TEST FAILED: %0d failed assertions or $error messages", failed);
      $fatal(1, "failed assertions");
    end
  endtask

endpackage
