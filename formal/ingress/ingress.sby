[tasks]
align part mapped
align_cover part
alloc counts mapped
record_after counts mapped
unit mapped

[options]
align: mode prove
align: depth 4
align_cover: mode cover
align_cover: depth 30
alloc: mode bmc
alloc: depth 30
record_after: mode bmc
record_after: depth 10
unit: mode bmc
unit: depth 14
multiclock off

[engines]
align: smtbmc yices
align_cover: smtbmc yices
alloc: abc bmc3
record_after: abc bmc3
unit: abc bmc3

[script]
part: read_slang -DSYNTHESIS -DFORMAL --top otf_ingress_align_formal \
part:   otf_pkg.sv otf_lane_if.sv otf_event_if.sv otf_fill_ctl_if.sv otf_cfg_if.sv otf_ram_1r1w_abstract.sv \
part:   otf_ingress_pkg.sv otf_ingress_fifo.sv otf_ingress_head.sv otf_ingress_zipper.sv otf_ingress_vote.sv \
part:   otf_ingress_align.sv otf_ingress_merge.sv otf_ingress_alloc.sv otf_ingress.sv \
part:   otf_ingress_props.sv otf_ingress_align_formal.sv
part: prep -top otf_ingress_align_formal
part: chformal -assert -remove otf_ingress_align_formal/*a_take_hit otf_ingress_align_formal/*a_bad_hit otf_ingress_align_formal/*a_input otf_ingress_align_formal/*a_shadow otf_ingress_align_formal/*a_link_full otf_ingress_align_formal/*a_index otf_ingress_align_formal/*a_record* otf_ingress_align_formal/*a_take_count
part: chformal -cover -remove otf_ingress_align_formal/*c_record
align_cover: chformal -assert -remove
counts: read_slang -DSYNTHESIS -DFORMAL --top otf_ingress_alloc_formal \
counts:   otf_pkg.sv otf_lane_if.sv otf_event_if.sv otf_fill_ctl_if.sv otf_cfg_if.sv otf_ram_1r1w_abstract.sv \
counts:   otf_ingress_pkg.sv otf_ingress_fifo.sv otf_ingress_head.sv otf_ingress_zipper.sv otf_ingress_vote.sv \
counts:   otf_ingress_align.sv otf_ingress_merge.sv otf_ingress_alloc.sv otf_ingress.sv \
counts:   otf_ingress_props.sv otf_ingress_alloc_formal.sv
counts: prep -top otf_ingress_alloc_formal
alloc: chformal -assert -remove otf_ingress_alloc_formal/*a_record_after
record_after: chformal -assert -remove otf_ingress_alloc_formal/*a_take_count otf_ingress_alloc_formal/*a_index otf_ingress_alloc_formal/*a_record otf_ingress_alloc_formal/*a_record_count
counts: chformal -assert -remove otf_ingress_alloc_formal/*a_marker_pop otf_ingress_alloc_formal/*a_consume_* otf_ingress_alloc_formal/*a_close_ready otf_ingress_alloc_formal/*a_late_timeout otf_ingress_alloc_formal/*a_take_hit otf_ingress_alloc_formal/*a_bad_hit otf_ingress_alloc_formal/*a_input otf_ingress_alloc_formal/*a_shadow otf_ingress_alloc_formal/*a_link_full
unit: read_slang -DSYNTHESIS -DFORMAL -DOTF_RAM_KEEP=32 --top otf_ingress_formal \
unit:   otf_pkg.sv otf_lane_if.sv otf_event_if.sv otf_fill_ctl_if.sv otf_cfg_if.sv otf_ram_1r1w_abstract.sv \
unit:   otf_ingress_pkg.sv otf_ingress_fifo.sv otf_ingress_head.sv otf_ingress_zipper.sv otf_ingress_vote.sv \
unit:   otf_ingress_align.sv otf_ingress_merge.sv otf_ingress_alloc.sv otf_ingress.sv \
unit:   otf_ingress_props.sv otf_ingress_formal.sv
unit: prep -top otf_ingress_formal
unit: chformal -assert -remove otf_ingress_formal/*a_record_after
mapped: memory_map
align_cover: memory -nomap

[files]
../../rtl/common/otf_pkg.sv
../../rtl/common/otf_lane_if.sv
../../rtl/common/otf_event_if.sv
../../rtl/common/otf_fill_ctl_if.sv
../../rtl/common/otf_cfg_if.sv
../egress/otf_ram_1r1w_abstract.sv
../../rtl/ingress/otf_ingress_pkg.sv
../../rtl/ingress/otf_ingress_fifo.sv
../../rtl/ingress/otf_ingress_head.sv
../../rtl/ingress/otf_ingress_zipper.sv
../../rtl/ingress/otf_ingress_vote.sv
../../rtl/ingress/otf_ingress_align.sv
../../rtl/ingress/otf_ingress_merge.sv
../../rtl/ingress/otf_ingress_alloc.sv
../../rtl/ingress/otf_ingress.sv
otf_ingress_props.sv
otf_ingress_formal.sv
otf_ingress_align_formal.sv
otf_ingress_alloc_formal.sv
