// Egress order and progress properties

module otf_egress_props
  import otf_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned ORDER_DEPTH = 4096,
    parameter int unsigned TRACKED_CANDS = MaxCands,
    parameter int unsigned PROGRESS_SLACK = 10,
    localparam int unsigned SlotIdW = $clog2(NUM_SLOTS),
    localparam int unsigned OrderW = $clog2(ORDER_DEPTH),
    localparam int unsigned TrackW = $clog2(TRACKED_CANDS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start_valid,
    input logic                        start_ready,
    input event_rec_t                  start_rec,
    input logic                        start_drop,
    input logic       [   SlotIdW-1:0] start_slot,
    input logic                        done_valid,
    input logic                        done_ready,
    input logic       [     SlotW-1:0] done_slot,
    input logic       [CandCountW-1:0] done_count,
    input logic                        ret_valid,
    input logic                        ret_ready,
    input retire_t                     ret,
    input logic       [      OutW-1:0] out_word,
    input logic                        out_valid,
    input logic                        out_last,
    input logic                        out_ready,
    input logic                        event_drop,
    input logic                        trailer_lost
);

`ifdef FORMAL
  // Compare a slice of each word in the proof: the flag, the tag or candidate, both counts, DROPPED and the
  // lowest byte. The data path treats every bit alike, and the unchecked bits leave the cone of influence.
  localparam logic [OutW-1:0] CheckMask = {32'hFFFF_FFFF, 11'd0, 1'b1, 76'd0, 8'hFF};
`endif

  // Events in start order
  logic [TagW-1:0] ev_tag_q[ORDER_DEPTH];
  logic [ORDER_DEPTH-1:0] ev_drop_q;
  logic [ORDER_DEPTH-1:0] ev_done_q;
  logic [CandCountW-1:0] ev_count_q[ORDER_DEPTH];
  logic [CandCountW-1:0] ev_retired_q[ORDER_DEPTH];
  logic [CandCountW-1:0] ev_accepted_q[ORDER_DEPTH];
  logic [ORDER_DEPTH-1:0][TRACKED_CANDS-1:0] ev_accept_map_q;
  logic [ORDER_DEPTH-1:0][TRACKED_CANDS-1:0] ev_sent_map_q;
  logic [OutW-1:0] word_q[ORDER_DEPTH*TRACKED_CANDS];
  logic [OrderW-1:0] in_ptr_q;
  logic [OrderW-1:0] out_ptr_q;
  logic drop_report_q;

  // Event owning each slot
  logic [NUM_SLOTS-1:0] slot_live_q;
  logic [OrderW-1:0] slot_event_q[NUM_SLOTS];

  logic start;
  logic grant;
  logic drop;
  logic done;
  logic retire;
  logic word_out;
  logic trailer_out;
  logic track_out;
  trailer_word_t trailer;
  logic [CandIdW-1:0] track_cand;
  logic [OrderW-1:0] done_event;
  logic [OrderW-1:0] ret_event;
  logic [OrderW-1:0] owner_event;
  logic owner_complete;

  logic pending;
  logic [TagW-1:0] head_tag;
  logic head_drop;
  logic head_complete;
  logic [CandCountW-1:0] head_count;
  logic [CandCountW-1:0] head_accepted;
  logic [TRACKED_CANDS-1:0] head_accept_map;
  logic [TRACKED_CANDS-1:0] head_sent_map;
  logic [OutW-1:0] head_word;
  logic [CandCountW:0] progress_q;
  logic [CandCountW:0] progress_bound;



  assign start = start_valid && start_ready;
  assign grant = start && !start_drop;
  assign drop = start && start_drop;
  assign done = done_valid && done_ready;
  assign retire = ret_valid && ret_ready;
  assign word_out = out_valid && out_ready;
  assign trailer_out = word_out && out_last;
  assign track_out = word_out && !out_last;
  assign trailer = trailer_word_t'(out_word);
  assign track_cand = out_word[OutW-2-:CandIdW];
  assign done_event = slot_event_q[SlotIdW'(done_slot)];
  assign ret_event = slot_event_q[SlotIdW'(ret.slot)];

  // Event that last took the granted slot
  assign owner_event = slot_event_q[start_slot];
  assign owner_complete = ev_done_q[owner_event] && (ev_retired_q[owner_event] == ev_count_q[owner_event]);

  // Oldest event whose trailer is still due
  assign pending = (out_ptr_q != in_ptr_q);
  assign head_tag = ev_tag_q[out_ptr_q];
  assign head_drop = ev_drop_q[out_ptr_q];
  assign head_count = ev_count_q[out_ptr_q];
  assign head_accepted = ev_accepted_q[out_ptr_q];
  assign head_accept_map = ev_accept_map_q[out_ptr_q];
  assign head_sent_map = ev_sent_map_q[out_ptr_q];
  assign head_word = word_q[{out_ptr_q, TrackW'(track_cand)}];
  assign head_complete = pending && (head_drop ||
      (ev_done_q[out_ptr_q] && (ev_retired_q[out_ptr_q] == head_count)));

  // Record starts, remove a dropped event again when its trailer is lost
  // A drop is reported before the next start is accepted, so a lost event is always the newest entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ptr_q <= '0;
      out_ptr_q <= '0;
      drop_report_q <= 1'b0;
    end else begin
      if (start) in_ptr_q <= in_ptr_q + 1'b1;
      else if (event_drop && trailer_lost) in_ptr_q <= in_ptr_q - 1'b1;
      if (trailer_out) out_ptr_q <= out_ptr_q + 1'b1;
      if (drop) drop_report_q <= 1'b1;
      else if (event_drop) drop_report_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else if (grant) begin
      slot_live_q[start_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) slot_event_q[start_slot] <= in_ptr_q;
  end

  // Follow each event from start to trailer
  always_ff @(posedge clk) begin
    if (start) begin
      ev_tag_q[in_ptr_q] <= start_rec.tag;
      ev_drop_q[in_ptr_q] <= start_drop;
      ev_done_q[in_ptr_q] <= 1'b0;
      ev_retired_q[in_ptr_q] <= '0;
      ev_accepted_q[in_ptr_q] <= '0;
      ev_accept_map_q[in_ptr_q] <= '0;
      ev_sent_map_q[in_ptr_q] <= '0;
    end
    if (done) begin
      ev_done_q[done_event]  <= 1'b1;
      ev_count_q[done_event] <= done_count;
    end
    if (retire) begin
      ev_retired_q[ret_event] <= ev_retired_q[ret_event] + 1'b1;
      if (ret.accept) begin
        ev_accepted_q[ret_event] <= ev_accepted_q[ret_event] + 1'b1;
        ev_accept_map_q[ret_event][TrackW'(ret.cand)] <= 1'b1;
        word_q[{ret_event, TrackW'(ret.cand)}] <= ret.word;
      end
    end
    if (track_out) ev_sent_map_q[out_ptr_q][TrackW'(track_cand)] <= 1'b1;
  end

  // Cycles that a complete head event has waited on a ready output
  assign progress_bound = (CandCountW + 1)'(PROGRESS_SLACK) + (head_drop ? '0 : (CandCountW + 1)'(head_accepted));

  always_ff @(posedge clk) begin
    if (!rst_n || trailer_out || !out_ready || !head_complete) begin
      progress_q <= '0;
    end else if (progress_q != '1) begin
      progress_q <= progress_q + 1'b1;
    end
  end

  // Reachability
  c_sent_trailer :
  cover property (@(posedge clk) rst_n && trailer_out && !head_drop && (head_accepted >= 2));
  c_drop_trailer :
  cover property (@(posedge clk) rst_n && trailer_out && head_drop);
  c_regrant :
  cover property (@(posedge clk) rst_n && grant && slot_live_q[start_slot]);
  c_lost :
  cover property (@(posedge clk) rst_n && event_drop && trailer_lost);

`ifdef FORMAL
  logic wait_q;
  logic [OutW-1:0] wait_data_q;
  logic wait_last_q;

  // Output word seen waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    wait_data_q <= out_word;
    wait_last_q <= out_last;
  end

  logic owned_free_ok;
  logic drop_blocked_ok;
  logic lost_ok;
  logic trailer_pending_ok;
  logic trailer_tag_ok;
  logic trailer_kind_ok;
  logic trailer_counts_ok;
  logic trailer_tracks_ok;
  logic track_head_ok;
  logic track_accepted_ok;
  logic track_once_ok;
  logic track_data_ok;
  logic progress_ok;
  logic hold_ok;
  logic capacity_ok;

  // Property terms
  assign owned_free_ok = !grant || !slot_live_q[start_slot] || owner_complete;
  assign drop_blocked_ok = !start || !drop_report_q;
  assign lost_ok = !(event_drop && trailer_lost) || (in_ptr_q != out_ptr_q);
  assign trailer_pending_ok = !trailer_out || pending;
  assign trailer_tag_ok = !trailer_out || (trailer.tag == head_tag);
  assign trailer_kind_ok = !trailer_out || (trailer.flags[FlagDropped] == head_drop);
  assign trailer_counts_ok = !trailer_out || head_drop ||
      (head_complete && (trailer.track_count == head_accepted) && (trailer.cand_count == head_count));
  assign trailer_tracks_ok = !trailer_out || head_drop || (head_sent_map == head_accept_map);
  assign track_head_ok = !track_out || (pending && !head_drop);
  assign track_accepted_ok = !track_out ||
      ((CandCountW'(track_cand) < CandCountW'(TRACKED_CANDS)) && head_accept_map[TrackW'(track_cand)]);
  assign track_once_ok = !track_out || !head_sent_map[TrackW'(track_cand)];
  assign track_data_ok = !track_out || ((out_word & CheckMask) == (head_word & CheckMask));
  assign progress_ok = (progress_q <= progress_bound);
  assign hold_ok = !wait_q || (out_valid && ((out_word & CheckMask) == (wait_data_q & CheckMask)) &&
      (out_last == wait_last_q));
  assign capacity_ok = (OrderW'(in_ptr_q - out_ptr_q) != OrderW'(ORDER_DEPTH - 1));

  // Reach the cases above in one trace, which the reach tasks expect to fail
  logic [3:0] reached_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_q <= '0;
    end else begin
      reached_q[0] <= reached_q[0] || (trailer_out && !head_drop && (head_accepted >= 2));
      reached_q[1] <= reached_q[1] || grant && slot_live_q[start_slot];
      reached_q[2] <= reached_q[2] || (trailer_out && head_drop);
      reached_q[3] <= reached_q[3] || (event_drop && trailer_lost);
    end
  end

  a_reach_sent :
  assert property (@(posedge clk) !rst_n || (reached_q[1:0] != 2'b11));
  a_reach_all :
  assert property (@(posedge clk) !rst_n || (reached_q != 4'b1111));

  a_owned :
  assert property (@(posedge clk) !rst_n || owned_free_ok);
  a_drop_blocked :
  assert property (@(posedge clk) !rst_n || drop_blocked_ok);
  a_lost :
  assert property (@(posedge clk) !rst_n || lost_ok);
  a_trailer_pending :
  assert property (@(posedge clk) !rst_n || trailer_pending_ok);
  a_trailer_tag :
  assert property (@(posedge clk) !rst_n || trailer_tag_ok);
  a_trailer_kind :
  assert property (@(posedge clk) !rst_n || trailer_kind_ok);
  a_trailer_counts :
  assert property (@(posedge clk) !rst_n || trailer_counts_ok);
  a_trailer_tracks :
  assert property (@(posedge clk) !rst_n || trailer_tracks_ok);
  a_track_head :
  assert property (@(posedge clk) !rst_n || track_head_ok);
  a_track_accepted :
  assert property (@(posedge clk) !rst_n || track_accepted_ok);
  a_track_once :
  assert property (@(posedge clk) !rst_n || track_once_ok);
  a_track_data :
  assert property (@(posedge clk) !rst_n || track_data_ok);
  a_progress :
  assert property (@(posedge clk) !rst_n || progress_ok);
  a_hold :
  assert property (@(posedge clk) !rst_n || hold_ok);
  a_capacity :
  assert property (@(posedge clk) !rst_n || capacity_ok);
`else
  // Slots
  assert property (@(posedge clk) disable iff (!rst_n) grant && slot_live_q[start_slot] |-> owner_complete)
  else $error("egress props: slot %0d granted again before its event completed", start_slot);

  assert property (@(posedge clk) disable iff (!rst_n) drop_report_q |-> !start)
  else $error("egress props: event started before the previous drop was reported");

  assert property (@(posedge clk) disable iff (!rst_n) event_drop && trailer_lost |-> (in_ptr_q != out_ptr_q))
  else $error("egress props: trailer reported lost after it was sent");

  // Trailers in start order, each once
  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> pending)
  else $error("egress props: trailer with no event due");

  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> (trailer.tag == head_tag))
  else $error("egress props: trailer tag %0d, expected %0d", trailer.tag, head_tag);

  assert property (@(posedge clk) disable iff (!rst_n) trailer_out |-> (trailer.flags[FlagDropped] == head_drop))
  else $error("egress props: trailer of tag %0d has the wrong drop flag", head_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_out && !head_drop |-> head_complete && (trailer.track_count == head_accepted) &&
      (trailer.cand_count == head_count))
  else $error("egress props: trailer of tag %0d before completion or with wrong counts", head_tag);

  // Tracks of the head event, each accepted one once and before the trailer
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_out && !head_drop |-> (head_sent_map == head_accept_map))
  else $error("egress props: trailer of tag %0d left before all its tracks", head_tag);

  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> pending && !head_drop)
  else $error("egress props: track word with no sent event due");

  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> head_accept_map[TrackW'(track_cand)])
  else $error("egress props: track %0d of tag %0d was not accepted", track_cand, head_tag);

  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> !head_sent_map[TrackW'(track_cand)])
  else $error("egress props: track %0d of tag %0d sent twice", track_cand, head_tag);

  assert property (@(posedge clk) disable iff (!rst_n) track_out |-> (out_word == head_word))
  else $error("egress props: track %0d of tag %0d corrupted", track_cand, head_tag);

  // Progress of a complete head event
  assert property (@(posedge clk) disable iff (!rst_n) progress_q <= progress_bound)
  else
    $error(
        "egress props: complete event of tag %0d waited %0d cycles on a ready output",
        head_tag,
        progress_q
    );

  // Output holds while it waits
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_word
  ) && $stable(
      out_last
  ))
  else $error("egress props: output word changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      OrderW'(in_ptr_q - out_ptr_q) != OrderW'(ORDER_DEPTH - 1))
  else $error("egress props: more events outstanding than the checker holds");
`endif

endmodule

bind otf_egress otf_egress_props #(
    .NUM_SLOTS(NUM_SLOTS),
`ifdef FORMAL
    .ORDER_DEPTH(16),
    .TRACKED_CANDS(4)
`else
    .ORDER_DEPTH(1024)
`endif
) u_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .start_valid (slot.start_valid),
    .start_ready (slot.start_ready),
    .start_rec   (slot.start_rec),
    .start_drop  (slot.start_drop),
    .start_slot  (slot.start_slot),
    .done_valid  (slot.done_valid),
    .done_ready  (slot.done_ready),
    .done_slot   (slot.done_slot),
    .done_count  (slot.done_count),
    .ret_valid   (ret.valid),
    .ret_ready   (ret.ready),
    .ret         (ret.ret),
    .out_word    (out.word),
    .out_valid   (out.valid),
    .out_last    (out.word[otf_pkg::OutW-1]),
    .out_ready   (out.ready),
    .event_drop  (stat.event_drop),
    .trailer_lost(stat.trailer_lost)
);
