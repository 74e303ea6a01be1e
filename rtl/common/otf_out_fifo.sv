// Output FIFO and register

module otf_out_fifo #(
    parameter int unsigned DEPTH = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [otf_pkg::OutW-1:0] in_word,
    input  logic                     in_side,
    output logic                     room,
    input  logic                     held_valid,
    input  logic [otf_pkg::OutW-1:0] held_word,
    input  logic                     held_side,
    output logic                     held_leaves,
    output logic                     out_valid,
    output logic [otf_pkg::OutW-1:0] out_word,
    output logic                     out_side,
    input  logic                     out_ready,
    output logic                     empty
);
  import otf_pkg::*;

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic [OutW-1:0] fifo_q[DEPTH];
  logic [DEPTH-1:0] side_q;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [CountW-1:0] count;
  logic fifo_empty;
  logic out_free;
  logic load;
  logic load_held;
  logic held_out_q;

  // Credit for one more word, counting the word written in this cycle
  // The word leaving in this cycle is not counted, so out_ready stays off the path to the writer.
  assign room = (count + CountW'(in_valid)) < CountW'(DEPTH);

  // Refill the output register whenever it is free or being taken
  // The held word loads only behind every FIFO word, and once until it has left.
  assign out_free = !out_valid || out_ready;
  assign load = !fifo_empty && out_free;
  assign load_held = held_valid && !held_out_q && fifo_empty && out_free;
  assign held_leaves = held_out_q && out_valid && out_ready;

  otf_fifo_ptr #(
      .DEPTH(DEPTH)
  ) u_ptr (
      .clk   (clk),
      .rst_n (rst_n),
      .push  (in_valid),
      .pop   (load),
      .wr_ptr(wr_ptr),
      .rd_ptr(rd_ptr),
      .count (count),
      .empty (fifo_empty)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fifo_q[wr_ptr] <= in_word;
      side_q[wr_ptr] <= in_side;
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      held_out_q <= 1'b0;
    end else begin
      if (load || load_held) out_valid <= 1'b1;
      else if (out_ready) out_valid <= 1'b0;
      if (load_held) held_out_q <= 1'b1;
      else if (held_leaves) held_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_word <= fifo_q[rd_ptr];
      out_side <= side_q[rd_ptr];
    end else if (load_held) begin
      out_word <= held_word;
      out_side <= held_side;
    end
  end

  assign empty = fifo_empty && !out_valid;

endmodule
