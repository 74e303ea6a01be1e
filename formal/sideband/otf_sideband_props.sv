// Sideband order, accounting and progress properties

module otf_sideband_props
  import otf_pkg::*;
#(
    parameter int unsigned RING = 16,
    parameter int unsigned TRACKED_CANDS = MaxCands,
    localparam int unsigned RingW = $clog2(RING),
    localparam int unsigned TrackW = $clog2(TRACKED_CANDS)
) (
    input logic clk,
    input logic rst_n,

    input logic            in_valid,
    input logic            in_ready,
    input logic [OutW-1:0] in_word,
    input logic            in_bank,

    input logic            out_valid,
    input logic            out_ready,
    input logic [OutW-1:0] out_word,
    input logic            out_bank,

    input logic [1:0][SbSides-1:0]    bank_enable,
    input logic [1:0][SbTimeoutW-1:0] bank_timeout,

    input logic [SbSides-1:0]          tx_valid,
    input logic [SbSides-1:0]          tx_last,
    input logic [SbSides-1:0][SbW-1:0] tx_data,

    input logic [SbSides-1:0]          rx_valid,
    input logic [SbSides-1:0]          rx_last,
    input logic [SbSides-1:0][SbW-1:0] rx_data,
    input logic [SbSides-1:0]          rx_lost,

    input logic watch_word,
    input logic watch_trailer
);

  localparam int unsigned OrdW = 8;
  localparam int unsigned WordsW = 16;
  localparam int unsigned BeatsW = $clog2(SbCap + 2);
  localparam int unsigned TagCount = 2 ** TagW;

  // Loading, comparison, one decision per event held and the read of the last word, beside the timeout and the
  // words ahead. The count starts in the cycle after the take, which is the cycle of the markers.
  localparam int unsigned ProgressFixed = (SbCap + 1) + (SbCap + 7) + SbEvents + 3;

  // Bits that the unit writes into the trailer of a held event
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

  // Compare a slice of each word in the proof: the type, the candidate or tag, the counts, the flags, the bank
  // and the lowest byte. The unit moves every bit alike, and the unchecked bits leave the cone of influence.
  function automatic logic [OutW-1:0] trailer_check_bits();
    trailer_word_t bits;
    bits = '0;
    bits.is_trailer = 1'b1;
    bits.tag = '1;
    bits.track_count = '1;
    bits.bank = 1'b1;
    bits.flags = '1;
    bits.sb_removed = '1;
    return bits;
  endfunction

`ifdef FORMAL
  localparam logic [OutW-1:0] TrackMask = {11'h7FF, 109'd0, 8'hFF};
  localparam logic [OutW-1:0] TrailerMask = trailer_check_bits();
`else
  localparam logic [OutW-1:0] TrackMask = '1;
  localparam logic [OutW-1:0] TrailerMask = '1;
`endif

  // Beat fields of a track word
  function automatic sb_track_t beat_of(input logic [OutW-1:0] word);
    /* verilator lint_off UNUSEDSIGNAL */
    track_word_t track;
    /* verilator lint_on UNUSEDSIGNAL */
    sb_track_t   beat;
    track = track_word_t'(word);
    beat = '0;
    beat.z0 = track.z0[15:2];
    beat.cot_theta = track.cot_theta[15:2];
    beat.phi0 = track.phi0;
    beat.qopt = track.qopt;
    return beat;
  endfunction

  function automatic logic [TrackW:0] ones(input logic [TRACKED_CANDS-1:0] bits);
    logic [TrackW:0] count;
    count = '0;
    for (int unsigned c = 0; c < TRACKED_CANDS; c++) count = count + (TrackW + 1)'(bits[c]);
    return count;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  track_word_t in_track;
  trailer_word_t in_trailer;
  track_word_t out_track;
  trailer_word_t out_trailer;
  sb_marker_t [SbSides-1:0] tx_marker;
  sb_marker_t [SbSides-1:0] rx_marker;
  /* verilator lint_on UNUSEDSIGNAL */

  logic take;
  logic take_track;
  logic take_trailer;
  logic word_out;
  logic track_out;
  logic trailer_out;
  logic [TrackW-1:0] in_cand;
  logic [TrackW-1:0] out_cand;
  logic [SbSides-1:0] take_enable;
  logic in_side;

  assign take = in_valid && in_ready;
  assign in_track = track_word_t'(in_word);
  assign in_trailer = trailer_word_t'(in_word);
  assign take_track = take && !in_word[OutW-1];
  assign take_trailer = take && in_word[OutW-1];
  assign in_cand = TrackW'(in_track.cand);
  assign take_enable = bank_enable[in_bank];
  assign in_side = (in_track.phi0 >= 0);

  assign word_out = out_valid && out_ready;
  assign out_track = track_word_t'(out_word);
  assign out_trailer = trailer_word_t'(out_word);
  assign track_out = word_out && !out_word[OutW-1];
  assign trailer_out = word_out && out_word[OutW-1];
  assign out_cand = TrackW'(out_track.cand);

  for (genvar side = 0; side < SbSides; side++) begin : g_marker
    assign tx_marker[side] = sb_marker_t'(tx_data[side]);
    assign rx_marker[side] = sb_marker_t'(rx_data[side]);
  end

  // Reference of the transmit links
  logic [SbSides-1:0][SbCountW-1:0] ref_count_q;
  logic [SbSides-1:0] ref_valid_q;
  logic [SbSides-1:0] ref_last_q;
  logic [SbSides-1:0][SbW-1:0] ref_data_q;
  logic [SbSides-1:0] ref_send;
  logic [SbSides-1:0] ref_marker;
  sb_marker_t [SbSides-1:0] ref_marker_word;

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      ref_send[side] = take_track && in_track.flag_overlap && (in_side == 1'(side)) && take_enable[side] &&
          (ref_count_q[side] < SbCountW'(SbCap));
      ref_marker[side] = take_trailer && take_enable[side];
      ref_marker_word[side] = '0;
      ref_marker_word[side].dropped = in_trailer.flags[FlagDropped];
      ref_marker_word[side].count = ref_count_q[side];
      ref_marker_word[side].tag = in_trailer.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      ref_valid_q <= '0;
    end else begin
      for (int side = 0; side < SbSides; side++) begin
        if (take_trailer) ref_count_q[side] <= '0;
        else if (ref_send[side]) ref_count_q[side] <= ref_count_q[side] + 1'b1;
        ref_valid_q[side] <= ref_send[side] || ref_marker[side];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < SbSides; side++) begin
      ref_last_q[side] <= ref_marker[side];
      ref_data_q[side] <= ref_marker[side] ? SbW'(ref_marker_word[side]) : SbW'(beat_of(in_word));
    end
  end

  // Beats on each transmit link since its last marker
  logic [SbSides-1:0][SbCountW-1:0] tx_beats_q;
  logic [SbSides-1:0] took_q;
  logic [SbSides-1:0] took_enable_q;
  logic took_trailer_q;
  logic [TagW-1:0] took_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_beats_q <= '0;
      took_q <= '0;
      took_enable_q <= '0;
      took_trailer_q <= 1'b0;
    end else begin
      for (int side = 0; side < SbSides; side++) begin
        if (tx_valid[side]) tx_beats_q[side] <= tx_last[side] ? '0 : tx_beats_q[side] + 1'b1;
        took_q[side] <= take;
        took_enable_q[side] <= take && take_enable[side];
      end
      took_trailer_q <= take_trailer;
    end
  end

  always_ff @(posedge clk) begin
    took_tag_q <= in_trailer.tag;
  end

  // Receive links: a neighbour event is good when its marker is written with the count of the track beats
  // written since the previous written marker, at most SbCap of them, and no beat was lost in between.
  logic [SbSides-1:0][BeatsW-1:0] rx_beats_q;
  logic [SbSides-1:0] rx_loss_q;
  logic [SbSides-1:0][TagCount-1:0] rx_good_q;
  logic [SbSides-1:0] rx_good;

  always_comb begin
    for (int side = 0; side < SbSides; side++) begin
      rx_good[side] = rx_valid[side] && rx_last[side] && !rx_lost[side] && !rx_loss_q[side] &&
          (rx_beats_q[side] <= BeatsW'(SbCap)) && (rx_marker[side].count == SbCountW'(rx_beats_q[side]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_beats_q <= '0;
      rx_loss_q  <= '0;
      rx_good_q  <= '0;
    end else begin
      for (int side = 0; side < SbSides; side++) begin
        if (rx_valid[side] && rx_lost[side]) begin
          rx_loss_q[side] <= 1'b1;
        end else if (rx_valid[side] && rx_last[side]) begin
          rx_loss_q[side]  <= 1'b0;
          rx_beats_q[side] <= '0;
        end else if (rx_valid[side] && (rx_beats_q[side] <= BeatsW'(SbCap))) begin
          rx_beats_q[side] <= rx_beats_q[side] + 1'b1;
        end
        if (rx_good[side]) rx_good_q[side][rx_marker[side].tag] <= 1'b1;
      end
    end
  end

  // Events in flight, numbered in take order on both sides of the unit
  logic [OrdW-1:0] in_ord_q;
  logic [OrdW-1:0] out_ord_q;
  logic [RingW-1:0] in_slot;
  logic [RingW-1:0] out_slot;
  logic [RING-1:0][TRACKED_CANDS-1:0] taken_q;
  logic [RING-1:0][TRACKED_CANDS-1:0] left_q;
  logic [RING-1:0][TRACKED_CANDS-1:0] sent_q;
  logic [RING-1:0][TRACKED_CANDS-1:0] side_q;
  logic [RING-1:0][TagW-1:0] tag_q;
  logic [RING-1:0][SbSides-1:0] needed_q;
  logic [RING-1:0] held_q;
  logic [WordsW-1:0] taken_words_q;
  logic [WordsW-1:0] left_words_q;
  logic [RingW-1:0] sent_slot_q;
  logic [TrackW-1:0] sent_cand_q;
  logic [SbSides-1:0] sent_expect_q;
  sb_track_t sent_beat_q;
  logic [TRACKED_CANDS-1:0] out_removed;
  logic [SbSides-1:0] out_missing;

  assign in_slot  = RingW'(in_ord_q);
  assign out_slot = RingW'(out_ord_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ord_q <= '0;
      out_ord_q <= '0;
      taken_words_q <= '0;
      left_words_q <= '0;
      sent_expect_q <= '0;
    end else begin
      if (take_trailer) in_ord_q <= in_ord_q + 1'b1;
      if (trailer_out) out_ord_q <= out_ord_q + 1'b1;
      if (take) taken_words_q <= taken_words_q + 1'b1;
      if (word_out) left_words_q <= left_words_q + 1'b1;
      for (int side = 0; side < SbSides; side++) begin
        sent_expect_q[side] <= take_track && (in_side == 1'(side));
      end
    end
  end

  always_ff @(posedge clk) begin
    sent_slot_q <= in_slot;
    sent_cand_q <= in_cand;
    sent_beat_q <= beat_of(in_word);
  end

  // Clear a slot when its trailer leaves and fill it from the takes and the transmit links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q  <= '0;
      left_q   <= '0;
      sent_q   <= '0;
      needed_q <= '0;
      held_q   <= '0;
    end else begin
      if (trailer_out) begin
        taken_q[out_slot]  <= '0;
        left_q[out_slot]   <= '0;
        sent_q[out_slot]   <= '0;
        needed_q[out_slot] <= '0;
        held_q[out_slot]   <= 1'b0;
      end else if (track_out) begin
        left_q[out_slot][out_cand] <= 1'b1;
      end
      if (take_track) begin
        taken_q[in_slot][in_cand] <= 1'b1;
        side_q[in_slot][in_cand]  <= in_side;
      end
      if (take) held_q[in_slot] <= |take_enable;
      for (int side = 0; side < SbSides; side++) begin
        if (sent_expect_q[side] && tx_valid[side] && !tx_last[side] && (tx_data[side] == SbW'(sent_beat_q))) begin
          sent_q[sent_slot_q][sent_cand_q] <= 1'b1;
          needed_q[sent_slot_q][side] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_trailer) tag_q[in_slot] <= in_trailer.tag;
  end

  assign out_removed = taken_q[out_slot] & ~left_q[out_slot];
  assign out_missing = {out_trailer.flags[FlagSbHiMissing], out_trailer.flags[FlagSbLoMissing]};

  // Last track to leave in the event at the output
  logic out_open_q;
  logic [TrackW-1:0] out_last_cand_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
    end else if (word_out) begin
      out_open_q <= track_out;
    end
  end

  always_ff @(posedge clk) begin
    if (track_out) out_last_cand_q <= out_cand;
  end

  // One watched track word, picked at its take
  logic word_watch_q;
  logic [OrdW-1:0] word_ord_q;
  logic [TrackW-1:0] word_cand_q;
  logic [OutW-1:0] word_q;
  logic word_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_watch_q <= 1'b0;
    end else begin
      if (!word_watch_q && take_track && watch_word) word_watch_q <= 1'b1;
      else if (word_watch_q && trailer_out && (out_ord_q == word_ord_q)) word_watch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!word_watch_q && take_track && watch_word) begin
      word_ord_q <= in_ord_q;
      word_cand_q <= in_cand;
      word_q <= in_word;
      word_bank_q <= in_bank;
    end
  end

  // One watched trailer, picked at its take, with the words ahead of it and the longest timeout
  logic trailer_watch_q;
  logic [OrdW-1:0] trailer_ord_q;
  logic [OutW-1:0] trailer_q;
  logic trailer_bank_q;
  logic trailer_held_q;
  logic [WordsW-1:0] wait_q;
  logic [WordsW-1:0] wait_bound_q;
  logic [SbTimeoutW-1:0] timeout_max;
  logic quiet_q;

  assign timeout_max = (bank_timeout[0] > bank_timeout[1]) ? bank_timeout[0] : bank_timeout[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trailer_watch_q <= 1'b0;
    end else begin
      if (!trailer_watch_q && take_trailer && watch_trailer) trailer_watch_q <= 1'b1;
      else if (trailer_watch_q && trailer_out && (out_ord_q == trailer_ord_q)) trailer_watch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!trailer_watch_q && take_trailer && watch_trailer) begin
      trailer_ord_q <= in_ord_q;
      trailer_q <= in_word;
      trailer_bank_q <= in_bank;
      trailer_held_q <= |take_enable;
      wait_bound_q <= WordsW'(ProgressFixed) + WordsW'(timeout_max) + (taken_words_q - left_words_q) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!trailer_watch_q) wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  // Progress is checked only while the output has been ready and the receive links silent since reset
  always_ff @(posedge clk) begin
    if (!rst_n) quiet_q <= 1'b1;
    else if (!out_ready || (rx_valid != '0)) quiet_q <= 1'b0;
  end

  // Transmit links
  for (genvar side = 0; side < SbSides; side++) begin : g_tx
    a_tx_beat :
    assert property (@(posedge clk) !rst_n || (tx_valid[side] == ref_valid_q[side]) && (!tx_valid[side] ||
        ((tx_last[side] == ref_last_q[side]) && (tx_data[side] == ref_data_q[side]))))
    else
      $error(
          "sideband props: side %0d sent %0d/%0d %h where %0d/%0d %h was due",
          side,
          tx_valid[side],
          tx_last[side],
          tx_data[side],
          ref_valid_q[side],
          ref_last_q[side],
          ref_data_q[side]
      );

    a_tx_cap :
    assert property (@(posedge clk) !rst_n || !tx_valid[side] || tx_last[side] || (tx_beats_q[side] < SbCountW'(SbCap)))
    else $error("sideband props: more than %0d tracks of one event sent on side %0d", SbCap, side);

    a_tx_count :
    assert property (@(posedge clk) !rst_n || !tx_valid[side] || !tx_last[side] ||
        (tx_marker[side].count == tx_beats_q[side]))
    else
      $error("sideband props: marker of side %0d counts %0d, %0d sent", side, tx_marker[side].count, tx_beats_q[side]);

    a_tx_marker :
    assert property (@(posedge clk) !rst_n || !tx_valid[side] || !tx_last[side] ||
        (took_trailer_q && (tx_marker[side].tag == took_tag_q)))
    else $error("sideband props: marker of tag %0d on side %0d without that trailer taken", tx_marker[side].tag, side);

    a_tx_disabled :
    assert property (@(posedge clk) !rst_n || !tx_valid[side] || (took_q[side] && took_enable_q[side]))
    else $error("sideband props: beat on side %0d without a word of a bank that enables it", side);
  end

  // Output words
  a_out_due :
  assert property (@(posedge clk) !rst_n || !trailer_out || (out_ord_q != in_ord_q))
  else $error("sideband props: trailer left with none taken");

  a_out_taken :
  assert property (@(posedge clk) !rst_n || !track_out ||
      ((out_cand == out_track.cand) && taken_q[out_slot][out_cand] && !left_q[out_slot][out_cand]))
  else $error("sideband props: track %0d left that was not taken or had left", out_track.cand);

  a_out_order :
  assert property (@(posedge clk) !rst_n || !(track_out && out_open_q) || (out_cand > out_last_cand_q))
  else $error("sideband props: track %0d left after track %0d of its event", out_cand, out_last_cand_q);

  a_out_data :
  assert property (@(posedge clk) !rst_n || !(word_watch_q && track_out && (out_ord_q == word_ord_q) &&
      (out_cand == word_cand_q)) || (((out_word & TrackMask) == (word_q & TrackMask)) && (out_bank == word_bank_q)))
  else $error("sideband props: track %0d left changed", out_track.cand);

  a_out_trailer :
  assert property (@(posedge clk) !rst_n || !(trailer_watch_q && trailer_out &&
      (out_ord_q == trailer_ord_q)) || ((out_bank == trailer_bank_q) &&
      ((out_word & TrailerMask & ~DecisionMask) == (trailer_q & TrailerMask & ~DecisionMask)) &&
      (trailer_held_q || ((out_word & TrailerMask) == (trailer_q & TrailerMask)))))
  else $error("sideband props: trailer of tag %0d left changed or out of order", out_trailer.tag);

  a_trailer_count :
  assert property (@(posedge clk) !rst_n || !trailer_out || ((out_trailer.sb_removed == SbCountW'(ones(
      out_removed
  ))) && (out_trailer.track_count == CandCountW'(ones(
      left_q[out_slot]
  )))))
  else
    $error(
        "sideband props: trailer of tag %0d counts %0d tracks and %0d removed",
        out_trailer.tag,
        out_trailer.track_count,
        out_trailer.sb_removed
    );

  a_missing_needed :
  assert property (@(posedge clk) !rst_n || !trailer_out || ((out_missing & ~needed_q[out_slot]) == '0))
  else $error("sideband props: trailer of tag %0d marks a side missing that it did not need", out_trailer.tag);

  // Removed tracks
  for (genvar side = 0; side < SbSides; side++) begin : g_ready
    logic [TRACKED_CANDS-1:0] on_side;

    assign on_side = (side == SbSideHi) ? side_q[out_slot] : ~side_q[out_slot];

    a_removed_sent :
    assert property (@(posedge clk) !rst_n || !trailer_out || ((out_removed & on_side & ~sent_q[out_slot]) == '0))
    else
      $error("sideband props: trailer of tag %0d follows a removed track not sent on side %0d", out_trailer.tag, side);

    a_removed_ready :
    assert property (@(posedge clk) !rst_n || !trailer_out || ((out_removed & on_side) == '0) ||
        (!out_missing[side] && rx_good_q[side][tag_q[out_slot]]))
    else
      $error(
          "sideband props: track of tag %0d removed on side %0d without a good neighbour event", out_trailer.tag, side
      );

    a_ready_good :
    assert property (@(posedge clk) !rst_n || !trailer_out || !held_q[out_slot] || !needed_q[out_slot][side] ||
        out_missing[side] || rx_good_q[side][tag_q[out_slot]])
    else $error("sideband props: side %0d ready for tag %0d without a good neighbour event", side, out_trailer.tag);
  end

  // Progress
  a_progress :
  assert property (@(posedge clk) !rst_n || !quiet_q || !trailer_watch_q || (wait_q <= wait_bound_q))
  else $error("sideband props: trailer not out %0d cycles after it was taken", wait_q);

  a_capacity :
  assert property (@(posedge clk) !rst_n || (OrdW'(in_ord_q - out_ord_q) < OrdW'(RING)))
  else $error("sideband props: more than %0d events in the unit", RING - 1);

  // Reachability
  c_removed :
  cover property (@(posedge clk) rst_n && trailer_out && (out_trailer.sb_removed != '0));
  c_missing :
  cover property (@(posedge clk) rst_n && trailer_out && (out_missing != '0));
  c_cap :
  cover property (@(posedge clk) rst_n && tx_valid[SbSideLo] && tx_last[SbSideLo] &&
      (tx_marker[SbSideLo].count == SbCountW'(SbCap)));

endmodule

`ifndef FORMAL
bind otf_sideband otf_sideband_props u_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in.valid),
    .in_ready     (in.ready),
    .in_word      (in.word),
    .in_bank      (in.bank),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_word     (out.word),
    .out_bank     (out.bank),
    .bank_enable  ({cfg.bank[1].sb_enable, cfg.bank[0].sb_enable}),
    .bank_timeout ({cfg.bank[1].sb_timeout, cfg.bank[0].sb_timeout}),
    .tx_valid     ({tx[1].valid, tx[0].valid}),
    .tx_last      ({tx[1].last, tx[0].last}),
    .tx_data      ({tx[1].data, tx[0].data}),
    .rx_valid     ({rx[1].valid, rx[0].valid}),
    .rx_last      ({rx[1].last, rx[0].last}),
    .rx_data      ({rx[1].data, rx[0].data}),
    .rx_lost      (stat.sb_rx_lost),
    .watch_word   (1'b1),
    .watch_trailer(1'b1)
);
`endif
