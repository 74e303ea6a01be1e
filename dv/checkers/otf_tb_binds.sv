// Checker binds of the top-level test

bind otf_hough otf_hit_index_checker u_hit_index_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(geo.valid),
    .ht   (geo.ht),
    .hbuf (geo.hbuf),
    .eoe  (geo.eoe)
);

bind otf_kfupd otf_kf_cov_checker #(
    .FitD0(FIT_D0)
) u_kf_cov_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(kf.req_valid),
    .req      (kf.req),
    .res_valid(kf.res_valid),
    .res      (kf.res)
);

bind otf_top otf_cover_points u_cover_points (
    .clk        (clk),
    .rst_n      (dp_rst_done),
    .stat       (cfg_if.stat),
    .out_valid  (trk_tvalid),
    .out_ready  (trk_tready),
    .out_data   (trk_tdata),
    .sb_tx_data (sb_tx_tdata),
    .sb_tx_valid(sb_tx_tvalid),
    .sb_tx_last (sb_tx_tlast)
);

// The gate-level build has no stat bus, so the testbench reads the pulses through this tap
bind otf_top otf_link_full_tap u_link_full_tap (.stat(cfg_if.stat));

bind otf_top otf_event_tail_tap u_event_tail_tap (
    .clk         (clk),
    .rst_n       (dp_rst_done),
    .cand_valid  (cand_if.valid),
    .cand_ready  (cand_if.ready),
    .cand_beat   (cand_if.beat),
    .done_valid  (slot_if.done_valid),
    .done_ready  (slot_if.done_ready),
    .done_slot   (slot_if.done_slot),
    .done_count  (slot_if.done_count),
    .track_valid (track_if.valid),
    .track_ready (track_if.ready),
    .track       (track_if.trk),
    .retire_valid(retire_if.valid),
    .retire_ready(retire_if.ready),
    .retire      (retire_if.ret)
);
