[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top otf_egress_formal \
  otf_pkg.sv otf_slot_if.sv otf_retire_if.sv otf_ram_1r1w_abstract.sv \
  otf_egress_queue.sv otf_egress_emit.sv otf_egress_out.sv otf_egress.sv \
  otf_egress_props.sv otf_egress_formal.sv
prep -top otf_egress_formal
bmc: memory_map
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
