// Sideband unit without its matches

module otf_sideband_core
  import otf_pkg::*, otf_sideband_pkg::*;
#(
    localparam int unsigned HoldCountW = $clog2(SbCap + 1)
) (
    input  logic           clk,
    input  logic           rst_n,
           otf_cfg_if.unit cfg,
           otf_word_if.dst in,
           otf_word_if.src out,
           otf_sb_if.src   tx   [SbSides],
           otf_sb_if.dst   rx   [SbSides],
    output stat_t          stat,
    output logic           idle,

    // Own tracks to the matches and their results
    output logic      [ SbSides-1:0]                 list_valid,
    output sb_track_t [ SbSides-1:0]                 list_beat,
    output logic      [SbIndexW-1:0]                 list_index,
    output logic      [ SbQoptW-1:0]                 tol_qopt,
    output logic      [  SbPhiW-1:0]                 tol_phi0,
    output logic      [  SbCotW-1:0]                 tol_cot,
    output logic      [    SbZW-1:0]                 tol_z0,
    output logic      [ SbSides-1:0][HoldCountW-1:0] hold_count,
    output sb_track_t [ SbSides-1:0][     SbCap-1:0] hold_tracks,
    input  logic      [ SbSides-1:0]                 match_valid,
    input  logic      [ SbSides-1:0][  SbIndexW-1:0] match_index,
    input  logic      [ SbSides-1:0][     SbCap-1:0] match_hit,
    input  logic      [ SbSides-1:0][     SbCap-1:0] match_theirs
);

  // Input words
  // Only the trailer's tag and the track's beat fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  track_word_t in_track;
  trailer_word_t in_trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_is_trailer;
  logic ready_q;
  logic trailer_ok_q;
  logic track_waits_q;
  logic take;
  logic take_held;
  sb_track_t beat;
  logic [SbPtrW-1:0] wr_ptr_q;
  logic [SbPtrW-1:0] rd_ptr;
  logic [SbPtrW-1:0] used;
  logic [SbPtrW-1:0] used_next;
  sb_buf_t buf_wdata;
  logic [SbSeqW-1:0] taken_seq;
  logic [SbSeqW-1:0] read_seq;
  logic [SbSeqW-1:0] events_next;

  // Sides
  logic [SbSides-1:0] send;
  logic [SbSides-1:0][SbCountW-1:0] sent_count;
  logic [SbSides-1:0] release_hold;
  logic [SbSides-1:0] hold_full;
  logic [SbSides-1:0][TagW-1:0] hold_tag;
  logic [SbSides-1:0] hold_bad;
  // The neighbour's drop flag is kept with its event but takes no part in the decision
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SbSides-1:0] hold_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SbSides-1:0] marker_pending;
  logic [SbSides-1:0] rx_lost;
  logic [SbSides-1:0] rx_bad;
  logic [SbSides-1:0] rx_stale;

  // Decision
  logic open_held;
  sb_slot_t [SbEvents-1:0] slots;
  logic [SbEvents-1:0] decided;
  sb_record_t [SbEvents-1:0] records;
  logic removed;
  logic [SbSides-1:0] missing;
  logic engine_idle;
  logic out_empty;

  // Take words while the buffer has a free entry, and a trailer while fewer than SbEvents are held
  // Ready is not decoded from the offered word, so that egress sees no path through this unit. With
  // SbEvents held, a track word is taken only once it has waited a cycle, when its type is known.
  // Ready comes from registers alone, so rst_n has no path to it either. The reset clears it, which
  // keeps it low from the second cycle of a reset through the first cycle after it. In the first cycle
  // of a reset it keeps its value, and a word taken then is lost at the next edge, which resets this
  // unit and egress alike.
  assign in_track = track_word_t'(in.word);
  assign in_trailer = trailer_word_t'(in.word);
  assign in_is_trailer = in.word[OutW-1];
  assign in.ready = ready_q && (trailer_ok_q || track_waits_q);
  assign take = in.valid && in.ready;
  assign take_held = |cfg.bank[in.bank].sb_enable;

  assign used = wr_ptr_q - rd_ptr;
  assign used_next = used + SbPtrW'(take);
  assign events_next = taken_seq - read_seq + SbSeqW'(take && in_is_trailer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      ready_q <= 1'b0;
      trailer_ok_q <= 1'b1;
      track_waits_q <= 1'b0;
    end else begin
      if (take) wr_ptr_q <= wr_ptr_q + 1'b1;
      ready_q <= used_next < SbPtrW'(SbBufDepth);
      trailer_ok_q <= events_next < SbSeqW'(SbEvents);
      track_waits_q <= in.valid && !take && !in_is_trailer;
    end
  end

  // Reduce the track to its sideband beat
  always_comb begin
    beat = '0;
    beat.z0 = in_track.z0[15:2];
    beat.cot_theta = in_track.cot_theta[15:2];
    beat.phi0 = in_track.phi0;
    beat.qopt = in_track.qopt;
  end

  // Send overlap tracks and markers to the neighbours
  for (genvar side = 0; side < SbSides; side++) begin : g_side
    otf_sideband_tx #(
        .SIDE(side)
    ) u_tx (
        .clk   (clk),
        .rst_n (rst_n),
        .take  (take),
        .word  (in.word),
        .beat  (beat),
        .enable(cfg.bank[in.bank].sb_enable[side]),
        .tx    (tx[side]),
        .send  (send[side]),
        .count (sent_count[side])
    );

    otf_sideband_rx u_rx (
        .clk           (clk),
        .rst_n         (rst_n),
        .rx            (rx[side]),
        .release_hold  (release_hold[side]),
        .hold_full     (hold_full[side]),
        .hold_tag      (hold_tag[side]),
        .hold_bad      (hold_bad[side]),
        .hold_dropped  (hold_dropped[side]),
        .hold_count    (hold_count[side]),
        .hold_tracks   (hold_tracks[side]),
        .marker_pending(marker_pending[side]),
        .lost          (rx_lost[side]),
        .bad_released  (rx_bad[side])
    );
  end

  // Write every word into the event buffer, a sent track with its side and send index
  always_comb begin
    buf_wdata.held  = take_held;
    buf_wdata.sent  = |send;
    buf_wdata.side  = send[SbSideHi];
    buf_wdata.index = sent_count[send[SbSideHi]][SbIndexW-1:0];
    buf_wdata.bank  = in.bank;
    buf_wdata.word  = in.word;
  end

  // Decide each event once its needed markers are held or its deadline has passed
  otf_sideband_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .take          (take),
      .take_trailer  (in_is_trailer),
      .take_held     (take_held),
      .take_tag      (in_trailer.tag),
      .take_bank     (in.bank),
      .take_timeout  (cfg.bank[in.bank].sb_timeout),
      .wr_ptr        (wr_ptr_q),
      .send          (send),
      .sent_count    (sent_count),
      .beat          (beat),
      .hold_full     (hold_full),
      .hold_tag      (hold_tag),
      .hold_bad      (hold_bad),
      .marker_pending(marker_pending),
      .release_hold  (release_hold),
      .release_stale (rx_stale),
      .taken_seq     (taken_seq),
      .open_held     (open_held),
      .slots         (slots),
      .decided       (decided),
      .records       (records),
      .missing       (missing),
      .idle          (engine_idle),
      .list_valid    (list_valid),
      .list_beat     (list_beat),
      .list_index    (list_index),
      .tol_qopt      (tol_qopt),
      .tol_phi0      (tol_phi0),
      .tol_cot       (tol_cot),
      .tol_z0        (tol_z0),
      .match_valid   (match_valid),
      .match_index   (match_index),
      .match_hit     (match_hit),
      .match_theirs  (match_theirs)
  );

  // Pass the decided words on
  otf_sideband_out u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .buf_we   (take),
      .buf_waddr(wr_ptr_q[SbAddrW-1:0]),
      .buf_wdata(buf_wdata),
      .wr_ptr   (wr_ptr_q),
      .taken_seq(taken_seq),
      .open_held(open_held),
      .slots    (slots),
      .decided  (decided),
      .records  (records),
      .rd_ptr   (rd_ptr),
      .read_seq (read_seq),
      .out      (out),
      .removed  (removed),
      .empty    (out_empty)
  );

  // Register the counter pulses, so that no neighbour beat reaches otf_cfg in its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat <= '0;
    end else begin
      stat <= '0;
      stat.sb_removed <= removed;
      stat.sb_missing <= missing;
      // A side releases one event at a time, so an event both bad and stale counts once
      stat.sb_rx_bad <= rx_bad | rx_stale;
      stat.sb_rx_lost <= rx_lost;
    end
  end

  assign idle = (used == '0) && out_empty && engine_idle;

endmodule
