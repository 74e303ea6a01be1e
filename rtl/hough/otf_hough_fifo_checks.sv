// Hough lane FIFO checks

module otf_hough_fifo_checks #(
    parameter  int unsigned Depth = 128,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic          clk,
    input logic          rst_n,
    input logic          wr_en,
    input logic          pop,
    input logic          out_valid,
    input logic [PtrW:0] ram_count
);

  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (ram_count < (PtrW + 1)'(Depth)))
  else $error("lane FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_valid)
  else $error("lane FIFO underflow");

endmodule

bind otf_hough_fifo otf_hough_fifo_checks #(
    .Depth(Depth)
) u_checks (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (wr_en),
    .pop      (pop),
    .out_valid(out_valid),
    .ram_count(ram_count_q)
);
