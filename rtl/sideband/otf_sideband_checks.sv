// Sideband unit checks

`include "otf_checks.svh"

module otf_sideband_checks
  import otf_pkg::*, otf_sideband_pkg::*;
#(
    localparam int unsigned RxUsedW = $clog2(SbRxDepth) + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input logic                            in_ready,
    input logic [   OutW-1:0]              in_word,
    input logic                            in_bank,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [   OutW-1:0]              out_word,
    input logic                            out_bank,
    input logic [SbSides-1:0]              enable,
    input logic [SbSides-1:0]              tx_valid,
    input logic [SbSides-1:0]              tx_last,
    input logic [SbSides-1:0][    SbW-1:0] tx_data,
    input logic [SbSides-1:0]              rx_valid,
    input logic [SbSides-1:0]              rx_write,
    input logic [SbSides-1:0]              rx_read,
    input logic [SbSides-1:0][RxUsedW-1:0] rx_used,
    input logic [SbSides-1:0][RxUsedW-1:0] rx_waiting,
    input logic [SbSides-1:0]              hold_consume,
    input logic [SbSides-1:0]              hold_full,
    input logic                            take_held,
    input logic [ SbSeqW-1:0]              taken_seq,
    input logic [ SbSeqW-1:0]              read_seq,
    input logic                            unit_idle,
    input logic                            read_valid,
    input logic [   OutW-1:0]              read_word,
    input logic                            read_remove,
    input logic                            read_sent,
    input logic [   OutW-1:0]              read_pass
);

  localparam int unsigned SeqW = SbPtrW + 1;
  localparam int unsigned Shadow = 2 ** SeqW;
  localparam int unsigned LeaveDepth = 8;
  localparam int unsigned LeaveW = $clog2(LeaveDepth);

  // Bits that the unit writes into a held event's trailer
  function automatic logic [OutW-1:0] decision_bits();
    trailer_word_t bits;
    bits = '0;
    bits.track_count = '1;
    bits.sb_removed = '1;
    bits.flags[FlagSbLoMissing] = 1'b1;
    bits.flags[FlagSbHiMissing] = 1'b1;
    return bits;
  endfunction

  localparam logic [OutW-1:0] DecisionMask = decision_bits();

  // Only the counts, the bank and the type of a trailer are read
  /* verilator lint_off UNUSEDSIGNAL */
  trailer_word_t out_trailer;
  trailer_word_t read_trailer;
  trailer_word_t pass_trailer;
  sb_marker_t [SbSides-1:0] marker;
  /* verilator lint_on UNUSEDSIGNAL */

  logic take;
  logic sent;
  logic read_trailer_valid;

  // Words taken, in order, and the words due to leave
  logic [OutW-1:0] shadow_q[Shadow];
  logic [SeqW-1:0] taken_q;
  logic [SeqW-1:0] read_q;
  logic [SeqW-1:0] left_q;
  logic [SeqW-1:0] removed_q;
  logic [SeqW-1:0] leave_q[LeaveDepth];
  logic [LeaveW-1:0] leave_head_q;
  logic [LeaveW-1:0] leave_tail_q;
  logic [LeaveW:0] leave_count_q;

  // Event counts
  logic [CandCountW-1:0] passed_q;
  logic [CandCountW-1:0] event_removed_q;
  logic [SbSides-1:0][SbCountW-1:0] tx_tracks_q;

  // Offer after a take with nothing ahead
  logic [SbLatency-1:0] probe_q;
  logic [SbLatency-1:0][OutW-1:0] probe_word_q;

  assign take = in_valid && in_ready;
  assign sent = out_valid && out_ready;
  assign out_trailer = trailer_word_t'(out_word);
  assign read_trailer = trailer_word_t'(read_word);
  assign pass_trailer = trailer_word_t'(read_pass);
  assign read_trailer_valid = read_valid && read_word[OutW-1];

  // Out of reset at this edge and the one before
  `OTF_SETTLED(settled, clk, rst_n);

  for (genvar side = 0; side < SbSides; side++) begin : g_marker
    assign marker[side] = sb_marker_t'(tx_data[side]);
  end

  // Follow every word from its take through the buffer read to the output
  always_ff @(posedge clk) begin
    if (take) shadow_q[taken_q] <= in_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
      read_q <= '0;
      left_q <= '0;
      removed_q <= '0;
      leave_head_q <= '0;
      leave_tail_q <= '0;
      leave_count_q <= '0;
    end else begin
      if (take) taken_q <= taken_q + 1'b1;
      if (read_valid) read_q <= read_q + 1'b1;
      if (read_valid && read_remove) removed_q <= removed_q + 1'b1;
      if (read_valid && !read_remove) begin
        leave_q[leave_tail_q] <= read_q;
        leave_tail_q <= leave_tail_q + 1'b1;
      end
      if (sent) begin
        left_q <= left_q + 1'b1;
        leave_head_q <= leave_head_q + 1'b1;
      end
      leave_count_q <= leave_count_q + (LeaveW + 1)'(read_valid && !read_remove) - (LeaveW + 1)'(sent);
    end
  end

  // Word counts
  assert property (@(posedge clk) disable iff (!rst_n) SeqW'(taken_q - read_q) <= SeqW'(SbBufDepth))
  else $error("sideband: more words inside the buffer than it holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      (taken_q - left_q - removed_q) == (taken_q - read_q) + SeqW'(leave_count_q))
  else $error("sideband: a word was lost or sent twice");

  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> (read_q != taken_q))
  else $error("sideband: word read that was never taken");

  assert property (@(posedge clk) disable iff (!rst_n) sent |-> (leave_count_q != '0))
  else $error("sideband: word sent that was never read");

  // Order and contents
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (read_word == shadow_q[read_q]))
  else $error("sideband: word read out of order or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      sent && !out_word[OutW-1] |-> (out_word == shadow_q[leave_q[leave_head_q]]))
  else $error("sideband: track word out of order or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      sent && out_word[OutW-1] |->
      ((out_word & ~DecisionMask) == (shadow_q[leave_q[leave_head_q]] & ~DecisionMask)))
  else $error("sideband: trailer out of order or changed outside the sideband fields");

  // Trailers taken and not yet read
  assert property (@(posedge clk) disable iff (!rst_n) SbSeqW'(taken_seq - read_seq) <= SbSeqW'(SbEvents))
  else $error("sideband: more than %0d events held", SbEvents);

  // Only sent track words are removed
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_remove |-> !read_word[OutW-1] && read_sent)
  else $error("sideband: removed a word that was not a sent track");

  // Trailer counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
      event_removed_q <= '0;
    end else begin
      if (sent) passed_q <= out_word[OutW-1] ? '0 : passed_q + 1'b1;
      if (read_trailer_valid) event_removed_q <= '0;
      else if (read_valid && read_remove) event_removed_q <= event_removed_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sent && out_word[OutW-1] |-> (out_trailer.track_count == passed_q))
  else $error("sideband: trailer counts %0d tracks, %0d passed", out_trailer.track_count, passed_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      read_trailer_valid |-> (pass_trailer.sb_removed == SbCountW'(event_removed_q)) &&
      (pass_trailer.track_count == read_trailer.track_count - event_removed_q))
  else
    $error(
        "sideband: trailer reports %0d removed, %0d were", pass_trailer.sb_removed, event_removed_q
    );

  // Handshakes hold while they wait
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && in_valid && !in_ready |=> in_valid && $stable(
      in_word
  ) && $stable(
      in_bank
  ))
  else $error("sideband: input word withdrawn or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      settled && out_valid && !out_ready |=> out_valid && $stable(
      out_word
  ) && $stable(
      out_bank
  ))
  else $error("sideband: output word changed while waiting for ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_word[OutW-1] |-> (out_bank == out_trailer.bank))
  else $error("sideband: trailer leaves with the bank of another event");

  // Receive FIFOs and hold registers
  for (genvar side = 0; side < SbSides; side++) begin : g_rx
    assert property (@(posedge clk) disable iff (!rst_n) rx_waiting[side] <= RxUsedW'(SbRxDepth))
    else $error("sideband: receive FIFO %0d overflowed", side);

    assert property (@(posedge clk) disable iff (!rst_n) rx_read[side] |-> (rx_used[side] != '0))
    else $error("sideband: receive FIFO %0d read while empty", side);

    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[side] && (rx_waiting[side] != RxUsedW'(SbRxDepth)) |-> rx_write[side])
    else $error("sideband: beat of side %0d lost with room in its FIFO", side);

    assert property (@(posedge clk) disable iff (!rst_n) hold_consume[side] |-> !hold_full[side])
    else $error("sideband: hold register %0d loaded while it holds an event", side);
  end

  // Sent tracks and markers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_tracks_q <= '0;
    end else begin
      for (int side = 0; side < SbSides; side++) begin
        if (tx_valid[side]) tx_tracks_q[side] <= tx_last[side] ? '0 : tx_tracks_q[side] + 1'b1;
      end
    end
  end

  for (genvar side = 0; side < SbSides; side++) begin : g_tx
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[side] && tx_last[side] |-> (marker[side].count == tx_tracks_q[side]) &&
        (marker[side].rsvd == '0))
    else
      $error(
          "sideband: marker of side %0d counts %0d, %0d sent",
          side,
          marker[side].count,
          tx_tracks_q[side]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[side] && !tx_last[side] |-> (tx_tracks_q[side] < SbCountW'(SbCap)) &&
        (tx_data[side][SbW-1:SbW-2] == '0))
    else $error("sideband: more than %0d tracks sent on side %0d", SbCap, side);

    assert property (@(posedge clk) disable iff (!rst_n) settled && take && !enable[side] |=> !tx_valid[side])
    else $error("sideband: beat sent on disabled side %0d", side);

    assert property (@(posedge clk) disable iff (!rst_n) settled && tx_valid[side] |-> $past(take))
    else $error("sideband: beat sent on side %0d without a word taken", side);
  end

  // A word of an unheld event taken into an idle unit is offered after the fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_q <= '0;
    end else begin
      probe_q <= {probe_q[SbLatency-2:0], take && !take_held && unit_idle};
    end
  end

  always_ff @(posedge clk) begin
    probe_word_q <= {probe_word_q[SbLatency-2:0], in_word};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      probe_q[SbLatency-1] |-> out_valid && (out_word == probe_word_q[SbLatency-1]))
  else $error("sideband: word not offered %0d cycles after it was taken", SbLatency);

endmodule

bind otf_sideband_core otf_sideband_checks u_checks (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_word     (in.word),
    .in_bank     (in.bank),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_word    (out.word),
    .out_bank    (out.bank),
    .enable      (cfg.bank[in.bank].sb_enable),
    .tx_valid    ({tx[1].valid, tx[0].valid}),
    .tx_last     ({tx[1].last, tx[0].last}),
    .tx_data     ({tx[1].data, tx[0].data}),
    .rx_valid    ({rx[1].valid, rx[0].valid}),
    .rx_write    ({g_side[1].u_rx.write, g_side[0].u_rx.write}),
    .rx_read     ({g_side[1].u_rx.read, g_side[0].u_rx.read}),
    .rx_used     ({g_side[1].u_rx.used, g_side[0].u_rx.used}),
    .rx_waiting  ({g_side[1].u_rx.waiting, g_side[0].u_rx.waiting}),
    .hold_consume({g_side[1].u_rx.consume, g_side[0].u_rx.consume}),
    .hold_full   (hold_full),
    .take_held   (take_held),
    .taken_seq   (taken_seq),
    .read_seq    (read_seq),
    .unit_idle   (idle),
    .read_valid  (u_out.rvalid_q),
    .read_word   (u_out.entry.word),
    .read_remove (u_out.remove),
    .read_sent   (u_out.entry.sent),
    .read_pass   (u_out.pass_word)
);
