[tasks]
order
tracks
progress
cover

[options]
order: mode bmc
order: depth 16
tracks: mode bmc
tracks: depth 16
progress: mode bmc
progress: depth 20
cover: mode cover
cover: depth 14
multiclock off

[engines]
order: abc bmc3
tracks: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top otf_egress_formal \
  otf_pkg.sv otf_slot_if.sv otf_retire_if.sv otf_ram_1r1w_abstract.sv \
  otf_egress_queue.sv otf_egress_emit.sv otf_egress_out.sv otf_egress.sv \
  otf_egress_props.sv otf_egress_formal.sv
prep -top otf_egress_formal
order: chformal -assert -remove otf_egress_formal/*a_track_* otf_egress_formal/*a_trailer_counts otf_egress_formal/*a_trailer_tracks otf_egress_formal/*a_progress otf_egress_formal/*a_hold
tracks: chformal -assert -remove otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_trailer_pending otf_egress_formal/*a_trailer_tag otf_egress_formal/*a_trailer_kind otf_egress_formal/*a_capacity otf_egress_formal/*a_progress otf_egress_formal/*a_hold
progress: chformal -assert -remove otf_egress_formal/*a_track_* otf_egress_formal/*a_trailer_* otf_egress_formal/*a_owned otf_egress_formal/*a_drop_blocked otf_egress_formal/*a_lost otf_egress_formal/*a_capacity
cover: chformal -assert -remove
cover: chformal -cover -remove otf_egress_formal/*c_lost
~cover: memory_map
cover: memory -nomap

[files]
../../rtl/common/otf_pkg.sv
../../rtl/common/otf_slot_if.sv
../../rtl/common/otf_retire_if.sv
otf_ram_1r1w_abstract.sv
../../rtl/egress/otf_egress_queue.sv
../../rtl/egress/otf_egress_emit.sv
../../rtl/egress/otf_egress_out.sv
../../rtl/egress/otf_egress.sv
otf_egress_props.sv
otf_egress_formal.sv
