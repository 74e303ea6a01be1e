// FIFO pointer checks

module otf_fifo_ptr_checks #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic [  PtrW-1:0] wr_ptr_q,
    input logic [  PtrW-1:0] rd_ptr_q,
    input logic [CountW-1:0] count_q
);

  // Write only with room
  // A word written while the head leaves in the same cycle still fits.
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (32'(count_q) < DEPTH) || pop)
  else $error("fifo ptr: word written into a full FIFO");

  // Read only what was written
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count_q != '0))
  else $error("fifo ptr: word read from an empty FIFO");

  // Keep pointers and count in step
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(count_q) <= DEPTH) && (32'(wr_ptr_q) < DEPTH) && (32'(rd_ptr_q) < DEPTH)
      && (32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(count_q)) % DEPTH))
  else $error("fifo ptr: pointers out of step with the count");

endmodule

bind otf_fifo_ptr otf_fifo_ptr_checks #(
    .DEPTH(DEPTH)
) u_checks (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .pop     (pop),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q (count_q)
);
