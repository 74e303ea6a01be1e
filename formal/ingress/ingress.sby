[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 34
cover: mode cover
cover: depth 40
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DOTF_RAM_KEEP=32 --top otf_ingress_formal \
  otf_pkg.sv otf_lane_if.sv otf_event_if.sv otf_fill_ctl_if.sv otf_cfg_if.sv otf_ram_1r1w_abstract.sv \
  otf_ingress_pkg.sv otf_ingress_fifo.sv otf_ingress_head.sv otf_ingress_zipper.sv otf_ingress_vote.sv \
  otf_ingress_align.sv otf_ingress_alloc.sv otf_ingress.sv \
  otf_ingress_props.sv otf_ingress_formal.sv
prep -top otf_ingress_formal
bmc: memory_map
cover: memory -nomap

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
../../rtl/ingress/otf_ingress_alloc.sv
../../rtl/ingress/otf_ingress.sv
otf_ingress_props.sv
otf_ingress_formal.sv
