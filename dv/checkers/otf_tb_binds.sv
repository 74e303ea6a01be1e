// Checker binds of the top-level test

bind otf_hough otf_hit_index_checker u_hit_index_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(geo.valid),
    .ht   (geo.ht),
    .hbuf (geo.hbuf),
    .eoe  (geo.eoe)
);
