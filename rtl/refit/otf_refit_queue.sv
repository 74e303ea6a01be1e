// Refit track FIFO

module otf_refit_queue #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 1,
    parameter bit          COUNT_SENT = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    // Tracks taken, and written in the next cycle
    input  logic             reserve,
    input  logic             push,
    input  logic [WIDTH-1:0] push_trk,
    output logic             free,
    // Oldest track, held until it leaves
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_trk,
    output logic             empty
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] unread_q;
  logic [CountW-1:0] held_q;
  logic out_valid_q;
  logic read;
  logic sent;

  // Read the oldest track when the output register is free or leaving
  assign sent = out_valid_q && out_ready;
  assign read = (unread_q != '0) && (!out_valid_q || out_ready);

  // A slot is held from the handshake of its track until the track leaves the output register. With
  // COUNT_SENT the slot of the track leaving now counts as free, which is kept off the queue whose out_ready
  // is a port.
  assign free = ((held_q - CountW'(COUNT_SENT && sent)) != CountW'(DEPTH));

  otf_ram_1r1w #(
      .Depth(DEPTH),
      .Width(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr_q),
      .wdata(push_trk),
      .re   (read),
      .raddr(rd_ptr_q),
      .rdata(out_trk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      unread_q <= '0;
      held_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (read) rd_ptr_q <= rd_ptr_q + 1'b1;
      unread_q <= unread_q + CountW'(push) - CountW'(read);
      held_q   <= held_q + CountW'(reserve) - CountW'(sent);
      if (read) out_valid_q <= 1'b1;
      else if (sent) out_valid_q <= 1'b0;
    end
  end

  assign out_valid = out_valid_q;
  assign empty = (held_q == '0);

endmodule
