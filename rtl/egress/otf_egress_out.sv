// Egress output FIFO and register

module otf_egress_out #(
    parameter int unsigned FIFO_DEPTH = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [otf_pkg::OutW-1:0] in_data,
    input  logic                     in_bank,
    output logic                     can_issue,
    output logic                     out_valid,
    output logic [otf_pkg::OutW-1:0] out_word,
    output logic                     out_bank,
    input  logic                     out_ready,
    output logic                     empty
);
  import otf_pkg::*;

  localparam int unsigned PtrW = $clog2(FIFO_DEPTH);
  localparam int unsigned CountW = $clog2(FIFO_DEPTH + 1);

  logic [OutW-1:0] fifo_q[FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] bank_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic load;

  // Credit for one more issue, counting the word in the read stage
  assign can_issue = (count_q + CountW'(in_valid)) < CountW'(FIFO_DEPTH);

  // Refill the output register whenever it is free or being taken
  assign load = (count_q != '0) && (!out_valid || out_ready);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fifo_q[wr_ptr_q] <= in_data;
      bank_q[wr_ptr_q] <= in_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (in_valid) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (load) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + CountW'(in_valid) - CountW'(load);
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_word <= fifo_q[rd_ptr_q];
      out_bank <= bank_q[rd_ptr_q];
    end
  end

  assign empty = (count_q == '0) && !out_valid;

endmodule
