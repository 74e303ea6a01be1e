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

  // Stop the run at once on a check that cannot go on
  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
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

  // Open a vector file, failing the run when it is missing
  function automatic int open_vectors(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) fail({path, " not found"});
    return fd;
  endfunction

  // Errors that let a run go on, printed up to a report limit
  // verilator lint_off DECLFILENAME
  class ErrorLog;
    int unsigned count;
    string first;
    local string name;
    local int unsigned limit;

    // Name the source in every message, and print every error when the limit is zero
    function new(input string name = "", input int unsigned limit = 0);
      this.name = name;
      this.limit = limit;
      count = 0;
      first = "";
    endfunction

    function void error(input string text);
      string line;
      line = (name == "") ? text : {name, ": ", text};
      if (count == 0) first = line;
      count++;
      if (reporting()) $display("ERROR: %s", line);
    endfunction

    function void error_at(input longint unsigned cycle, input string text);
      error($sformatf("cycle %0d: %s", cycle, text));
    endfunction

    // Tell whether the last error was printed, so that a caller can add its detail lines
    function bit reporting();
      return (limit == 0) || (count <= limit);
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

  // End a run on its error log and then on the failed assertions
  task automatic verdict(input ErrorLog errors, input string what = "");
    if (errors.count != 0)
      fail($sformatf("%s (%0d errors, %0d failed assertions or $error messages)", errors.first, errors.count,
                     failed_checks()));
    pass(what);
  endtask

endpackage
