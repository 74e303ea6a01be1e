[tasks]
tx tx_group
order order_group
data data_group
removal removal_group
progress progress_group quiet
reach reach_group

[options]
tx: mode bmc
tx: depth 16
order: mode bmc
order: depth 16
data: mode bmc
data: depth 16
removal: mode bmc
removal: depth 16
progress: mode bmc
progress: depth 40
reach: mode cover
reach: depth 30
multiclock off

[engines]
tx_group: abc bmc3
order_group: abc bmc3
data_group: abc bmc3
removal_group: abc bmc3
progress_group: abc bmc3
reach_group: smtbmc yices

[script]
~quiet: read_slang -DSYNTHESIS -DFORMAL --top otf_sideband_formal -f sideband.f
quiet: read_slang -DSYNTHESIS -DFORMAL --top otf_sideband_formal -G QUIET=1 -f sideband.f
prep -top otf_sideband_formal
tx_group: chformal -assert -remove t:$check n:*a_tx_* %d
order_group: chformal -assert -remove t:$check n:*a_out_due n:*a_out_taken %u n:*a_trailer_count %u n:*a_capacity %u n:*a_hold_free %u %d
data_group: chformal -assert -remove t:$check n:*a_out_data n:*a_out_trailer %u %d
removal_group: chformal -assert -remove t:$check n:*a_removed_* n:*a_ready_good %u n:*a_missing_needed %u %d
progress_group: chformal -assert -remove t:$check n:*a_progress %d
memory -nomap

[files]
sideband.f
otf_pkg.sv ../../build/formal/sb_small/otf_pkg.sv
../../rtl/common/otf_cfg_if.sv
../../rtl/common/otf_word_if.sv
../../rtl/common/otf_sb_if.sv
../../rtl/common/otf_ram_1r1w.sv
../../rtl/sideband/otf_sideband_pkg.sv
../../rtl/sideband/otf_sideband_rx.sv
../../rtl/sideband/otf_sideband_tx.sv
../../rtl/sideband/otf_sideband_match.sv
../../rtl/sideband/otf_sideband_engine.sv
../../rtl/sideband/otf_sideband_out.sv
../../rtl/sideband/otf_sideband.sv
otf_sideband_props.sv
otf_sideband_formal.sv
