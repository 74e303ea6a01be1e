// Output FIFO checks

module otf_out_fifo_checks #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              load,
    input logic [CountW-1:0] count_q,
    input logic              held_valid,
    input logic              held_leaves
);

  // Write only with room
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (count_q < CountW'(DEPTH)) || load)
  else $error("out fifo: word written into a full FIFO");

  // Lower the held word's request once it has left
  assert property (@(posedge clk) disable iff (!rst_n) held_leaves |=> !held_valid)
  else $error("out fifo: held word still requested after it left");

endmodule

bind otf_out_fifo otf_out_fifo_checks #(
    .DEPTH(DEPTH)
) u_checks (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .load       (load),
    .count_q    (count_q),
    .held_valid (held_valid),
    .held_leaves(held_leaves)
);
