// Kalman scheduler FIFO checks

module otf_kfsched_fifo_checks (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic full,
    input logic pop,
    input logic valid
);

  assert property (@(posedge clk) !rst_n || !(push && full))
  else $error("kfsched fifo: push while full");

  assert property (@(posedge clk) !rst_n || !(pop && !valid))
  else $error("kfsched fifo: pop while empty");

endmodule

bind otf_kfsched_fifo otf_kfsched_fifo_checks u_checks (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .valid(valid)
);
