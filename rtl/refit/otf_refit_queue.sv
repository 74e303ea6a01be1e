// Refit track FIFO

module otf_refit_queue #(
    parameter int unsigned DEPTH      = 64,
    parameter int unsigned WIDTH      = 1,
    parameter bit          COUNT_SENT = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    // Tracks written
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
  logic [CountW-1:0] held_next;
  logic out_valid_q;
  logic read;
  logic sent;

  // Read the oldest track when the output register is free or leaving
  assign sent = out_valid_q && out_ready;
  assign read = (unread_q != '0) && (!out_valid_q || out_ready);

  // A slot stays held until its track leaves the output register. A track taken now is pushed in the next
  // cycle, so free counts this cycle's push, and the track leaving now only with COUNT_SENT.
  assign held_next = held_q + CountW'(push) - CountW'(COUNT_SENT && sent);
  assign free = (held_next != CountW'(DEPTH));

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
      held_q   <= held_q + CountW'(push) - CountW'(sent);
      if (read) out_valid_q <= 1'b1;
      else if (sent) out_valid_q <= 1'b0;
    end
  end

  assign out_valid = out_valid_q;
  assign empty = (held_q == '0);

endmodule
