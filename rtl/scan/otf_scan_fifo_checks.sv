// Scan queue checks

module otf_scan_fifo_checks #(
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic [CountW-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) (push && !pop) |-> (32'(count) < Depth))
  else $error("scan queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0))
  else $error("scan queue underflow");

endmodule

bind otf_scan_fifo otf_scan_fifo_checks #(
    .Depth(Depth)
) u_checks (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
