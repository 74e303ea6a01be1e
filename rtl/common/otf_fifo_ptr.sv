// FIFO pointers and count

module otf_fifo_ptr #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic              pop,
    output logic [  PtrW-1:0] wr_ptr,
    output logic [  PtrW-1:0] rd_ptr,
    output logic [CountW-1:0] count,
    output logic              empty
);

  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  if (DEPTH < 2) begin : g_depth_check
    $error("otf_fifo_ptr: a depth of %0d leaves no pointer bits", DEPTH);
  end

  // Advance a pointer around the ring
  // A depth that is not a power of two wraps before the pointer's own width does.
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  assign wr_ptr = wr_ptr_q;
  assign rd_ptr = rd_ptr_q;
  assign count  = count_q;
  assign empty  = (count_q == '0);

endmodule
