// Vertex finder checks

`include "otf_checks.svh"

module otf_pvfind_checks
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter int unsigned LATENCY = PvSearchLatency,
    parameter int unsigned HIST_LATENCY = PvHistLatency,
    parameter int unsigned MAX_WORDS = 6,
    parameter int unsigned NUM_BINS = PvBins
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic    [    OutW-1:0] in_word,
    input logic                   in_bank,
    input logic    [    OutW-1:0] out_tdata,
    input logic                   out_tvalid,
    input logic                   out_tlast,
    input logic                   out_tready,
    input logic                   event_out,
    input pv_bin_t [NUM_BINS-1:0] histogram
);

  localparam int unsigned Entries = 8;
  localparam int unsigned EntryW = $clog2(Entries);

  // Bits that the unit writes into a sent trailer
  function automatic logic [OutW-1:0] vertex_bits();
    trailer_word_t bits;
    bits = '0;
    bits.vtx_z0 = '1;
    bits.vtx_sum = '1;
    bits.vtx_tracks = '1;
    bits.flags[FlagNoVertex] = 1'b1;
    return bits;
  endfunction

  localparam logic [OutW-1:0] VertexMask = vertex_bits();

  // Only the flags and vertex fields of a trailer are read
  /* verilator lint_off UNUSEDSIGNAL */
  trailer_word_t in_trailer;
  trailer_word_t out_trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic sent;
  logic take_held;
  logic out_held;
  logic out_dropped;

  // Words taken and not yet sent, in order
  logic [Entries-1:0][OutW-1:0] expect_q;
  logic [EntryW-1:0] head_q;
  logic [EntryW-1:0] tail_q;
  logic [EntryW:0] pending_q;

  // Held trailer
  logic held_q;
  logic offered_q;
  logic [31:0] age_q;
  logic [31:0] stalls_q;

  // First word of each event, followed to its histogram update
  logic first_q;
  logic [HIST_LATENCY-1:0] first_pipe_q;
  logic histogram_empty;
  logic event_sent_q;

  assign in_trailer = trailer_word_t'(in_word);
  assign out_trailer = trailer_word_t'(out_tdata);
  assign take = in_valid && in_ready;
  assign sent = out_tvalid && out_tready;
  assign take_held = take && in_word[OutW-1] && !in_trailer.flags[FlagDropped];
  assign out_dropped = out_tlast && out_trailer.flags[FlagDropped];
  assign out_held = out_tvalid && out_tlast && !out_trailer.flags[FlagDropped];

  // Out of reset at this edge and the one before
  `OTF_SETTLED(settled, clk, rst_n);

  always_comb begin
    histogram_empty = 1'b1;
    for (int b = 0; b < NUM_BINS; b++) begin
      if (histogram[b] != '0) histogram_empty = 1'b0;
    end
  end

  // Follow the words through the unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else begin
      if (take) begin
        expect_q[tail_q] <= in_word;
        tail_q <= tail_q + 1'b1;
      end
      if (sent) head_q <= head_q + 1'b1;
      pending_q <= pending_q + (EntryW + 1)'(take) - (EntryW + 1)'(sent);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      offered_q <= 1'b0;
      age_q <= '0;
      stalls_q <= '0;
    end else begin
      if (take_held) begin
        held_q <= 1'b1;
        offered_q <= 1'b0;
        age_q <= 32'd1;
        stalls_q <= 32'(out_tvalid && !out_tready);
      end else if (held_q) begin
        if (out_held) offered_q <= 1'b1;
        if (out_held && out_tready) held_q <= 1'b0;
        age_q <= age_q + 1'b1;
        stalls_q <= stalls_q + 32'(out_tvalid && !out_tready);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      first_pipe_q <= '0;
      event_sent_q <= 1'b0;
    end else begin
      if (take) first_q <= in_word[OutW-1];
      first_pipe_q <= {first_pipe_q[HIST_LATENCY-2:0], take && first_q};
      event_sent_q <= sent && out_held;
    end
  end

  // Output holds while it waits
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tlast
  ))
  else $error("pvfind: output word changed while waiting for tready");

  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> (out_tlast == out_tdata[OutW-1]))
  else $error("pvfind: tlast does not match the word type");

  // Egress holds its word until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && in_valid && !in_ready |=> in_valid && $stable(
      in_word
  ) && $stable(
      in_bank
  ))
  else $error("pvfind: input word withdrawn or changed");

  // Every word leaves once, in order, with only the vertex fields of a trailer written
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_q) <= MAX_WORDS)
  else $error("pvfind: %0d words inside the unit", pending_q);

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> (pending_q != '0))
  else $error("pvfind: word sent that was never taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      sent && !out_tdata[OutW-1] |-> (out_tdata == expect_q[head_q]))
  else $error("pvfind: track word out of order or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      sent && out_tdata[OutW-1] |-> ((out_tdata & ~VertexMask) == (expect_q[head_q] & ~VertexMask)))
  else $error("pvfind: trailer out of order or changed outside the vertex fields");

  // Dropped trailers carry no vertex
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && out_dropped |-> (out_trailer.vtx_z0 == '0) && (out_trailer.vtx_sum == '0) &&
      (out_trailer.vtx_tracks == '0) && out_trailer.flags[FlagNoVertex])
  else $error("pvfind: dropped trailer with vertex fields");

  // The held trailer is offered after the search latency plus the output stalls, never before
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q && !offered_q && !out_held |-> (age_q < 32'(LATENCY) + stalls_q))
  else $error("pvfind: trailer held %0d cycles with %0d stalled", age_q, stalls_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      held_q && !offered_q && out_held |-> (age_q >= 32'(LATENCY)))
  else $error("pvfind: trailer offered %0d cycles after it was taken", age_q);

  // No word is taken while a trailer is held
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> !in_ready)
  else $error("pvfind: input ready while a trailer is held");

  // Every event starts from an empty histogram
  assert property (@(posedge clk) disable iff (!rst_n) first_pipe_q[HIST_LATENCY-1] |-> histogram_empty)
  else $error("pvfind: histogram not empty at the first word of an event");

  // Sent events are reported once
  assert property (@(posedge clk) disable iff (!rst_n) event_out == event_sent_q)
  else $error("pvfind: event_out does not follow the sent trailers");

endmodule

bind otf_pvfind otf_pvfind_checks #(
    .NUM_BINS(NUM_BINS)
) u_checks (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in.valid),
    .in_ready  (in.ready),
    .in_word   (in.word),
    .in_bank   (in.bank),
    .out_tdata (out_tdata),
    .out_tvalid(out_tvalid),
    .out_tlast (out_tlast),
    .out_tready(out_tready),
    .event_out (stat.event_out),
    .histogram (histogram)
);
