// Ingress link head

module otf_ingress_head
  import otf_pkg::*;
  import otf_ingress_pkg::*;
(
    input  link_mode_e             mode,
    input  logic                   head_valid,
    input  fifo_entry_t            head,
    input  logic                   empty,
    input  logic                   loss_pending,
    input  logic                   ev_open,
    input  logic        [TagW-1:0] expect_tag,
    input  logic                   expect_hold,
    input  logic                   take,
    input  logic                   consume,
    output logic                   pop,
    output stage_hit_t             hit_fields,
    output logic                   avail,
    output logic                   done,
    output logic                   parked,
    output logic                   marker_ok,
    output logic        [TagW-1:0] marker_tag,
    output logic                   first_marker,
    output logic                   flush_stop,
    output logic                   catchup_end,
    output logic                   bad_hit,
    output logic                   wrong_layer,
    output logic                   bad_marker,
    output logic                   stale_marker,
    output logic                   flag_bad_marker,
    output logic                   marked
);

  hit_word_t hit;
  // The upper bits of a marker word are zero
  // verilator lint_off UNUSEDSIGNAL
  marker_word_t marker;
  // verilator lint_on UNUSEDSIGNAL
  logic is_marker;
  logic is_hit;
  logic good_hit;
  logic removed;
  logic older;
  logic previous;
  logic flushing;
  logic flush_pop;
  logic own_pop;
  logic counted;

  // Classify the head beat
  assign hit = hit_word_t'(head.payload);
  assign marker = marker_word_t'(head.payload);
  assign is_marker = head_valid && head.last;
  assign is_hit = head_valid && !head.last;
  assign marker_ok = marker.ok;
  assign marker_tag = marker.tag;
  assign good_hit = !hit.bad && !hit.wrong_layer;

  assign hit_fields = hit.fields;

  // Normal operation: hits to the zipper, a marker parks the link
  assign avail = (mode == ModeRun) && is_hit && good_hit;
  assign parked = (mode == ModeRun) && is_marker;
  assign removed = (mode == ModeRun) && is_hit && !good_hit && ev_open;
  assign bad_hit = removed && hit.bad;
  assign wrong_layer = removed && !hit.bad;
  assign done = parked || (mode == ModeResync) || (mode == ModeOff);

  // Flushes compare well-formed markers with the expected tag
  assign flushing = (mode == ModeResync) || (mode == ModeCatchup);
  assign older = tag_older(marker.tag, expect_tag);
  assign previous = (marker.tag == expect_tag - 1'b1);
  assign flush_stop = flushing && is_marker && marker_ok && !expect_hold && !older;
  assign flush_pop = flushing && (is_hit || (is_marker && (!marker_ok || (!expect_hold && older))));
  assign catchup_end = (mode == ModeCatchup) && is_marker && marker_ok && !expect_hold && previous;
  assign stale_marker = (mode == ModeResync) && is_marker && marker_ok && !expect_hold && older;
  assign flag_bad_marker = (mode == ModeResync) && is_marker && !marker_ok;

  // Start-up discards through the first marker
  assign first_marker = (mode == ModeStart) && is_marker;
  assign bad_marker = flag_bad_marker || (first_marker && !marker_ok);

  assign own_pop = ((mode == ModeStart) && head_valid) || flush_pop || removed || (avail && take);
  assign pop = own_pop || (consume && parked);

  // A loss mark counts once the link is past its start-up discards
  // A pending mark on an empty FIFO counts as well, because the gap itself is then at the head. Without it a
  // link that goes late before its marked beat is written would flag the event after the one that lost.
  assign counted = (mode == ModeRun) || (mode == ModeResync) || (mode == ModeCatchup);
  assign marked = counted && ((head_valid && head.loss) || (empty && loss_pending));

endmodule
