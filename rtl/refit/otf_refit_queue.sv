// Forwarded tracks between the refit input and select

module otf_refit_queue
  import otf_pkg::*;
  import otf_refit_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    // Tracks released
    input  logic   push,
    input  track_t push_trk,
    output logic   free,
    // Forwarded tracks
    output logic   out_valid,
    input  logic   out_ready,
    output track_t out_trk,
    output logic   empty
);

  localparam int unsigned CountW = $clog2(RefitSlots + 1);

  logic [RefitSlotW-1:0] wr_ptr_q;
  logic [RefitSlotW-1:0] rd_ptr_q;
  logic [CountW-1:0] unread_q;
  logic [CountW-1:0] held_q;
  logic out_valid_q;
  logic read;
  logic sent;

  // A slot stays held until its track leaves the output register
  assign free = (held_q != CountW'(RefitSlots));

  // Read the oldest track when the output register is free or leaving
  assign sent = out_valid_q && out_ready;
  assign read = (unread_q != '0) && (!out_valid_q || out_ready);

  otf_ram_1r1w #(
      .Depth(RefitSlots),
      .Width($bits(track_t))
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
