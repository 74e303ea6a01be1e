// Scan queue in flops

module otf_scan_fifo #(
    parameter  int unsigned Depth  = 8,
    parameter  int unsigned Width  = 32,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push,
    input  logic [ Width-1:0] push_data,
    input  logic              pop,
    output logic              head_valid,
    output logic [ Width-1:0] head_data,
    output logic [CountW-1:0] count
);

  logic [Width-1:0] entries_q[Depth];
  logic [ PtrW-1:0] wr_ptr_q;
  logic [ PtrW-1:0] rd_ptr_q;

  // Advance a pointer with wrap at Depth
  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    if (32'(ptr) == Depth - 1) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[wr_ptr_q] <= push_data;
    end
  end

  assign head_valid = (count != '0);
  assign head_data  = entries_q[rd_ptr_q];

endmodule
