[tasks]
tx tx_group base
order order_group cut base
data data_group cut base
removal removal_group cut ready
progress progress_group quiet
cover cover_group base
reach reach_group ready

[options]
tx: mode bmc
tx: depth 30
order: mode bmc
order: depth 14
data: mode bmc
data: depth 14
removal: mode bmc
removal: depth 17
progress: mode bmc
progress: depth 32
cover: mode cover
cover: depth 12
reach: mode bmc
reach: depth 17
reach: expect fail
multiclock off

[engines]
tx_group: abc bmc3
order_group: abc bmc3
data_group: abc bmc3
removal_group: abc bmc3
progress_group: abc bmc3
cover_group: smtbmc yices
reach_group: abc bmc3

[script]
base: read_slang -DSYNTHESIS -DFORMAL --top otf_sideband_formal -f sideband.f
quiet: read_slang -DSYNTHESIS -DFORMAL --top otf_sideband_formal -G QUIET=1 -f sideband.f
ready: read_slang -DSYNTHESIS -DFORMAL --top otf_sideband_formal -G CAND_LIMIT=2 -G TIMEOUT_MAX=1 -G OUT_READY=1 -f sideband.f
prep -top otf_sideband_formal
flatten
cut: cutpoint w:*u_match.out_match w:*u_match.out_theirs
tx_group: chformal -assert -remove t:$check n:*a_tx_* %d
order_group: chformal -assert -remove t:$check n:*a_out_due n:*a_out_taken %u n:*a_out_order %u n:*a_trailer_count %u n:*a_capacity %u n:*a_hold_free %u %d
data_group: chformal -assert -remove t:$check n:*a_out_data n:*a_out_trailer %u %d
removal_group: chformal -assert -remove t:$check n:*a_removed_* n:*a_ready_good %u n:*a_missing_needed %u n:*a_read_removed %u %d
progress_group: chformal -assert -remove t:$check n:*a_progress %d
~reach_group: chformal -assert -remove n:*a_reach_*
reach_group: chformal -assert -remove t:$check n:*a_reach_removed %d
cover_group: chformal -cover -remove n:*c_removed
cover_group: chformal -assert -remove
opt_clean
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
../../rtl/sideband/otf_sideband_core.sv
../../rtl/sideband/otf_sideband.sv
otf_sideband_props.sv
otf_sideband_formal.sv
