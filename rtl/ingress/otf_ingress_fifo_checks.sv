// Ingress link FIFO checks

module otf_ingress_fifo_checks
  import otf_ingress_pkg::*;
#(
    parameter  int unsigned DEPTH = FifoDepth,
    localparam int unsigned PtrW  = $clog2(DEPTH) + 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clear,
    input logic            wr_valid,
    input logic            wr_last,
    input logic            write,
    input logic            full_drop,
    input logic [PtrW-1:0] occupancy,
    input logic [PtrW-1:0] wr_ptr,
    input logic [PtrW-1:0] rd_ptr,
    input logic [     1:0] head_count,
    input logic            read_pending,
    input logic            head_valid,
    input logic            pop
);

  // Every beat is written or counted, never held
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid && !clear) |-> (write ^ full_drop))
  else $error("ingress fifo: beat neither written nor discarded");

  // Hits stay out of the reserved entries
  assert property (@(posedge clk) disable iff (!rst_n)
      (write && !wr_last) |-> (occupancy < PtrW'(DEPTH - FifoReserve)))
  else $error("ingress fifo: hit written into a reserved entry");

  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PtrW'(DEPTH))
  else $error("ingress fifo: occupancy %0d above depth", occupancy);

  // Reads stay behind writes, heads within their registers
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr - rd_ptr) <= PtrW'(DEPTH))
  else $error("ingress fifo: read pointer passed the write pointer");

  assert property (@(posedge clk) disable iff (!rst_n)
      (3'(head_count) + 3'(read_pending)) <= 3'(HeadDepth))
  else $error("ingress fifo: head registers overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("ingress fifo: pop with no head");

  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !pop)
  else $error("ingress fifo: pop while cleared");

endmodule

`ifndef SYNTHESIS
bind otf_ingress_fifo otf_ingress_fifo_checks #(
    .DEPTH(DEPTH)
) u_checks (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .wr_valid    (wr_valid),
    .wr_last     (wr_last),
    .write       (write),
    .full_drop   (full_drop),
    .occupancy   (occupancy),
    .wr_ptr      (wr_ptr),
    .rd_ptr      (rd_ptr),
    .head_count  (head_count),
    .read_pending(read_pending),
    .head_valid  (head_valid),
    .pop         (pop)
);
`endif
