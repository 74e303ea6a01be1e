[tasks]
order order_group full
tracks tracks_group full
progress progress_group full
reach reach_group full
small_order order_group small
small_tracks tracks_group small
small_progress progress_group small
small_reach reach_group small
small_order_state state_group tag4
small_order_count count_group tag4
small_order_prove prove_group tag4

[options]
order: mode bmc
order: depth 15
tracks: mode bmc
tracks: depth 15
progress: mode bmc
progress: depth 20
reach: mode bmc
reach: depth 16
reach: expect fail
small_order: mode bmc
small_order: depth 20
small_tracks: mode bmc
small_tracks: depth 17
small_progress: mode bmc
small_progress: depth 24
small_reach: mode bmc
small_reach: depth 24
small_reach: expect fail
small_order_state: mode prove
small_order_state: depth 2
small_order_count: mode prove
small_order_count: depth 2
small_order_prove: mode prove
small_order_prove: depth 2
multiclock off

[engines]
order_group: abc bmc3
tracks_group: abc bmc3
progress_group: abc bmc3
reach_group: abc bmc3
state_group: smtbmc yices
count_group: smtbmc bitwuzla
prove_group: smtbmc bitwuzla

[script]
full: read_slang -DSYNTHESIS -DFORMAL --top otf_egress_formal \
full:   otf_pkg.sv otf_slot_if.sv otf_retire_if.sv otf_word_if.sv otf_ram_1r1w_abstract.sv \
full:   otf_fifo_ptr.sv otf_egress_queue.sv otf_egress_emit.sv otf_out_fifo.sv otf_egress.sv \
full:   otf_egress_props.sv otf_egress_order.sv otf_egress_formal.sv
small: read_slang -DSYNTHESIS -DFORMAL --top otf_egress_formal -G NUM_SLOTS=2 \
small:   otf_pkg_slots2.sv otf_slot_if.sv otf_retire_if.sv otf_word_if.sv otf_ram_1r1w_abstract.sv \
small:   otf_fifo_ptr.sv otf_egress_queue.sv otf_egress_emit.sv otf_out_fifo.sv otf_egress.sv \
small:   otf_egress_props.sv otf_egress_order.sv otf_egress_formal.sv
tag4: read_slang -DSYNTHESIS -DFORMAL --top otf_egress_formal -G NUM_SLOTS=2 \
tag4:   otf_pkg_tag4.sv otf_slot_if.sv otf_retire_if.sv otf_word_if.sv otf_ram_1r1w_abstract.sv \
tag4:   otf_fifo_ptr.sv otf_egress_queue.sv otf_egress_emit.sv otf_out_fifo.sv otf_egress.sv \
tag4:   otf_egress_props.sv otf_egress_order.sv otf_egress_formal.sv
prep -top otf_egress_formal
~reach_group: chformal -assert -remove otf_egress_formal/*a_reach_*
order_group: chformal -assert -remove otf_egress_formal/*a_order_* otf_egress_formal/*a_lemma_*
tracks_group: chformal -assert -remove otf_egress_formal/*a_order_* otf_egress_formal/*a_lemma_*
progress_group: chformal -assert -remove otf_egress_formal/*a_order_* otf_egress_formal/*a_lemma_*
reach_group: chformal -assert -remove otf_egress_formal/*a_order_* otf_egress_formal/*a_lemma_*
state_group: chformal -assert -remove t:$check n:*a_lemma_queue n:*a_lemma_slot %u n:*a_lemma_tail %u n:*a_lemma_emit* %u n:*a_lemma_out %u n:*a_lemma_track %u %d
count_group: chformal -assert2assume n:*a_lemma_queue n:*a_lemma_slot n:*a_lemma_tail n:*a_lemma_emit* n:*a_lemma_out n:*a_lemma_track
count_group: chformal -assert -remove t:$check n:*a_order_due n:*a_lemma_seq %u n:*a_lemma_span %u n:*a_lemma_pending %u %d
prove_group: chformal -assert2assume n:*a_lemma_queue n:*a_lemma_slot n:*a_lemma_tail n:*a_lemma_emit* n:*a_lemma_out n:*a_lemma_track n:*a_order_due n:*a_lemma_seq n:*a_lemma_span n:*a_lemma_pending
prove_group: chformal -assert -remove t:$check n:*a_order_tag n:*a_lemma_newest %u n:*a_lemma_watch %u %d
order_group: chformal -assert -remove otf_egress_formal/*a_track_* otf_egress_formal/*a_trailer_counts otf_egress_formal/*a_trailer_tracks otf_egress_formal/*a_progress otf_egress_formal/*a_hold
tracks_group: chformal -assert -remove otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_trailer_pending otf_egress_formal/*a_trailer_tag otf_egress_formal/*a_trailer_kind otf_egress_formal/*a_capacity otf_egress_formal/*a_progress otf_egress_formal/*a_hold
progress_group: chformal -assert -remove otf_egress_formal/*a_track_* otf_egress_formal/*a_trailer_* otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_capacity
reach: chformal -assert -remove otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_trailer_* otf_egress_formal/*a_track_* otf_egress_formal/*a_progress otf_egress_formal/*a_hold otf_egress_formal/*a_capacity otf_egress_formal/*a_reach_all
small_reach: chformal -assert -remove otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_trailer_* otf_egress_formal/*a_track_* otf_egress_formal/*a_progress otf_egress_formal/*a_hold otf_egress_formal/*a_capacity otf_egress_formal/*a_reach_sent
memory_map

[files]
../../rtl/common/otf_pkg.sv
small: otf_pkg_slots2.sv ../../build/formal/slots2/otf_pkg.sv
tag4: otf_pkg_tag4.sv ../../build/formal/tag4/otf_pkg.sv
../../rtl/common/otf_slot_if.sv
../../rtl/common/otf_retire_if.sv
../../rtl/common/otf_word_if.sv
otf_ram_1r1w_abstract.sv
../../rtl/common/otf_fifo_ptr.sv
../../rtl/egress/otf_egress_queue.sv
../../rtl/egress/otf_egress_emit.sv
../../rtl/common/otf_out_fifo.sv
../../rtl/egress/otf_egress.sv
otf_egress_props.sv
otf_egress_order.sv
otf_egress_formal.sv
