// Ingress unit testbench

module tb_ingress;

  logic full_start;
  logic full_done;
  logic small_done;
  int   full_errors;
  int   small_errors;

  // Full build, then the four-link build of the formal harness
  tb_ingress_bench #(
      .NL(12)
  ) u_full (
      .start      (full_start),
      .done       (full_done),
      .error_count(full_errors)
  );

  tb_ingress_bench #(
      .NL(4)
  ) u_small (
      .start      (full_done),
      .done       (small_done),
      .error_count(small_errors)
  );

  initial begin
    full_start = 1'b1;
    wait (full_done && small_done);
    if ((full_errors == 0) && (small_errors == 0)) begin
      otf_tb_verdict_pkg::pass("twelve-link and four-link builds");
    end else begin
      otf_tb_verdict_pkg::fail($sformatf("%0d errors with twelve links, %0d with four", full_errors, small_errors));
    end
  end

endmodule
