// Egress emission sequencer

module otf_egress_emit #(
    parameter  int unsigned NUM_SLOTS = 8,
    localparam int unsigned SlotIdW   = $clog2(NUM_SLOTS)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          head_valid,
    input  logic                                          head_is_drop,
    input  logic                [            SlotIdW-1:0] head_slot,
    input  logic                [      otf_pkg::TagW-1:0] head_tag,
    input  logic                [      otf_pkg::TagW-1:0] head_last_index,
    input  logic                                          head_bank,
    input  logic                [   otf_pkg::EvFlagW-1:0] head_flags,
    input  logic                [  otf_pkg::NumLinks-1:0] head_late_links,
    input  logic                                          slot_complete,
    input  logic                [  otf_pkg::MaxCands-1:0] slot_accepted,
    // The buffer bit of the record is not part of the trailer
    /* verilator lint_off UNUSEDSIGNAL */
    input  otf_pkg::event_rec_t                           slot_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [otf_pkg::CandCountW-1:0] slot_cand_count,
    input  logic                [otf_pkg::CandCountW-1:0] slot_track_count,
    input  logic                [   otf_pkg::EvFlagW-1:0] slot_done_flags,
    input  logic                                          trailer_lost,
    input  logic                                          can_issue,
    output logic                                          pop,
    output logic                                          pop_slot,
    output logic                [            SlotIdW-1:0] cur_slot,
    output logic                                          rd_en,
    output logic                [            SlotIdW-1:0] rd_slot,
    output logic                [   otf_pkg::CandIdW-1:0] rd_cand,
    output logic                                          issue_q,
    output logic                                          issue_trailer_q,
    output logic                [            SlotIdW-1:0] issue_slot_q,
    output logic                                          issue_bank_q,
    output logic                [      otf_pkg::OutW-1:0] trailer_q,
    output logic                                          busy
);
  import otf_pkg::*;

  localparam int unsigned GroupW = 8;
  localparam int unsigned NumGroups = MaxCands / GroupW;
  localparam int unsigned GroupIdW = $clog2(NumGroups);
  localparam int unsigned BitIdW = $clog2(GroupW);

  typedef enum logic [2:0] {
    EmitIdle,
    EmitLoad,
    EmitSeek,
    EmitTracks,
    EmitTrailer,
    EmitDrop
  } emit_state_e;

  emit_state_e state_q;
  logic [NumGroups-1:0][GroupW-1:0] bits_q;
  logic [NumGroups-1:0] groups_q;
  logic [GroupIdW-1:0] group_q;
  logic [GroupW-1:0] word_q;
  logic [TagW-1:0] index_q;
  logic lost_pending_q;

  // Copy of the queue head, taken while idle
  logic is_drop_q;
  logic [SlotIdW-1:0] slot_q;
  logic [TagW-1:0] tag_q;
  logic [TagW-1:0] last_index_q;
  logic bank_q;
  logic [EvFlagW-1:0] flags_q;
  logic [NumLinks-1:0] late_links_q;

  logic [GroupIdW-1:0] next_group;
  logic [BitIdW-1:0] next_bit;
  logic [GroupW-1:0] word_rest;
  logic issue_track;
  logic issue_trailer;
  trailer_word_t trailer;

  // Lowest pending group
  always_comb begin
    next_group = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (groups_q[g]) next_group = GroupIdW'(g);
    end
  end

  // Lowest candidate in the current group
  always_comb begin
    next_bit = '0;
    for (int b = GroupW - 1; b >= 0; b--) begin
      if (word_q[b]) next_bit = BitIdW'(b);
    end
  end

  assign word_rest = word_q & (word_q - 1'b1);

  // Issue decisions
  assign issue_track = (state_q == EmitTracks) && can_issue;
  assign issue_trailer = ((state_q == EmitTrailer) || (state_q == EmitDrop)) && can_issue;
  assign pop_slot = (state_q == EmitTrailer) && can_issue;
  assign pop = pop_slot || ((state_q == EmitDrop) && can_issue && (index_q == last_index_q));

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= EmitIdle;
    end else begin
      unique case (state_q)
        EmitIdle: begin
          if (head_valid) state_q <= EmitLoad;
        end
        EmitLoad: begin
          if (is_drop_q) begin
            state_q <= EmitDrop;
          end else if (slot_complete) begin
            state_q <= EmitSeek;
          end
        end
        EmitSeek: begin
          state_q <= (groups_q == '0) ? EmitTrailer : EmitTracks;
        end
        EmitTracks: begin
          if (issue_track && (word_rest == '0) && (groups_q == '0)) state_q <= EmitTrailer;
        end
        EmitTrailer, EmitDrop: begin
          if (pop) state_q <= EmitIdle;
        end
        default: state_q <= EmitIdle;
      endcase
    end
  end

  // Hold the head while it is being sent
  // The head entry never changes until it is popped: a drop record can be extended only while slot events
  // sit in front of it, so the copy stays exact.
  always_ff @(posedge clk) begin
    if (state_q == EmitIdle) begin
      is_drop_q <= head_is_drop;
      slot_q <= head_slot;
      tag_q <= head_tag;
      last_index_q <= head_last_index;
      bank_q <= head_bank;
      flags_q <= head_flags;
      late_links_q <= head_late_links;
    end
  end

  // Bitmap walk
  // The bitmap is copied once per event, then drained eight ids at a time so that each cycle needs only a
  // 16-bit and an 8-bit priority encoder.
  always_ff @(posedge clk) begin
    if (state_q == EmitLoad) begin
      bits_q <= slot_accepted;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        groups_q[g] <= |slot_accepted[g*GroupW+:GroupW];
      end
    end else if ((state_q == EmitSeek) || (issue_track && (word_rest == '0))) begin
      group_q <= next_group;
      word_q <= bits_q[next_group];
      groups_q[next_group] <= 1'b0;
    end else if (issue_track) begin
      word_q <= word_rest;
    end
  end

  // Position within a drop record
  always_ff @(posedge clk) begin
    if (state_q == EmitIdle) begin
      index_q <= '0;
    end else if ((state_q == EmitDrop) && issue_trailer) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Track lost trailers until the next trailer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_pending_q <= 1'b0;
    end else if (issue_trailer) begin
      lost_pending_q <= trailer_lost;
    end else if (trailer_lost) begin
      lost_pending_q <= 1'b1;
    end
  end

  // Build the trailer
  always_comb begin
    trailer = '0;
    trailer.is_trailer = 1'b1;
    if (state_q == EmitDrop) begin
      trailer.tag = tag_q + index_q;
      trailer.bank = bank_q;
      trailer.flags = flags_q;
      trailer.flags[FlagDropped] = 1'b1;
      trailer.late_links = late_links_q;
    end else begin
      trailer.tag = slot_rec.tag;
      trailer.track_count = slot_track_count;
      trailer.cand_count = slot_cand_count;
      trailer.hit_count = slot_rec.hit_count;
      trailer.bank = slot_rec.bank;
      trailer.flags = slot_rec.flags | slot_done_flags;
      trailer.late_links = slot_rec.late_links;
    end
    if (lost_pending_q) trailer.flags[FlagTrailerLost] = 1'b1;
  end

  // Read request for the next track
  assign rd_en   = issue_track;
  assign rd_slot = slot_q;
  assign rd_cand = {group_q, next_bit};

  // Issue stage register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue_track || issue_trailer;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_track || issue_trailer) begin
      issue_trailer_q <= issue_trailer;
      issue_slot_q <= slot_q;
      issue_bank_q <= bank_q;
      trailer_q <= trailer;
    end
  end

  assign busy = (state_q != EmitIdle);
  assign cur_slot = slot_q;

endmodule
