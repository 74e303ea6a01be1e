// Testbench verdict

package otf_tb_verdict_pkg;

  // Count errors through DPI, because +verilator+error+limit+N lets a run go on past failed assertions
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
