// Cover points of the verification plan

module otf_cover_points
  import otf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input stat_t                        stat,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [127:0]                 out_data,
    input logic [SbSides-1:0][SbW-1:0]  sb_tx_data,
    input logic [SbSides-1:0]           sb_tx_valid,
    input logic [SbSides-1:0]           sb_tx_last
);

  track_word_t   word;
  trailer_word_t trailer;
  logic          track_out;
  logic          trailer_out;

  assign word        = track_word_t'(out_data);
  assign trailer     = trailer_word_t'(out_data);
  assign track_out   = out_valid && out_ready && !word.is_trailer;
  assign trailer_out = out_valid && out_ready && trailer.is_trailer;

  sb_marker_t [SbSides-1:0] sb_marker;
  logic       [SbSides-1:0] sb_marker_out;

  for (genvar s = 0; s < SbSides; s++) begin : g_sb_side
    assign sb_marker[s]     = sb_marker_t'(sb_tx_data[s]);
    assign sb_marker_out[s] = sb_tx_valid[s] && sb_tx_last[s];
  end

  // Error cases of the event
  c_link_full: cover property (@(posedge clk) disable iff (!rst_n) |stat.link_full);
  c_bad_marker: cover property (@(posedge clk) disable iff (!rst_n) |stat.bad_marker);
  c_bad_hit: cover property (@(posedge clk) disable iff (!rst_n) |stat.bad_hit);
  c_stale_marker: cover property (@(posedge clk) disable iff (!rst_n) |stat.stale_marker);
  c_wrong_layer: cover property (@(posedge clk) disable iff (!rst_n) stat.wrong_layer);
  c_hit_cap: cover property (@(posedge clk) disable iff (!rst_n) stat.hit_cap);
  c_marker_timeout: cover property (@(posedge clk) disable iff (!rst_n) stat.marker_timeout);
  c_tag_mismatch: cover property (@(posedge clk) disable iff (!rst_n) stat.tag_mismatch);
  c_tag_jump: cover property (@(posedge clk) disable iff (!rst_n) stat.tag_jump);
  c_bin_full: cover property (@(posedge clk) disable iff (!rst_n) stat.bin_full);
  c_cand_cap: cover property (@(posedge clk) disable iff (!rst_n) stat.cand_cap);
  c_event_drop: cover property (@(posedge clk) disable iff (!rst_n) stat.event_drop);
  c_trailer_lost: cover property (@(posedge clk) disable iff (!rst_n) stat.trailer_lost);
  c_sat_track: cover property (@(posedge clk) disable iff (!rst_n) stat.sat_track);

  // Both configuration banks in use
  c_bank_one_in: cover property (@(posedge clk) disable iff (!rst_n) stat.event_in && stat.event_in_bank);
  c_bank_one_out: cover property (@(posedge clk) disable iff (!rst_n) stat.event_out && stat.event_out_bank);

  // Track flags at the output
  c_flag_refit: cover property (@(posedge clk) disable iff (!rst_n) track_out && word.flag_refit);
  c_flag_overlap: cover property (@(posedge clk) disable iff (!rst_n) track_out && word.flag_overlap);
  c_flag_sat: cover property (@(posedge clk) disable iff (!rst_n) track_out && word.flag_sat);
  c_six_layers: cover property (@(posedge clk) disable iff (!rst_n) track_out && (&word.layer_mask));
  c_five_layers: cover property (@(posedge clk) disable iff (!rst_n) track_out && !(&word.layer_mask));

  // Output held off with a word waiting
  c_out_stall: cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

  // Vertex finder results at the output
  c_pv_vertex: cover property (@(posedge clk) disable iff (!rst_n) stat.event_vertex);
  c_pv_no_vertex: cover property (@(posedge clk) disable iff (!rst_n)
      trailer_out && !trailer.flags[FlagDropped] && trailer.flags[FlagNoVertex]);
  c_pv_sum_saturated: cover property (@(posedge clk) disable iff (!rst_n)
      trailer_out && !trailer.flags[FlagNoVertex] && (&trailer.vtx_sum));
  c_pv_dropped: cover property (@(posedge clk) disable iff (!rst_n) trailer_out && trailer.flags[FlagDropped]);
  c_pv_trailer_held: cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && trailer.is_trailer && !trailer.flags[FlagDropped]);

  // Sideband outcomes, the first four as the testbench finds them at the ports
  c_sb_removed_lo: cover property (@(posedge clk) disable iff (!rst_n) tb_top_pkg::sb_removed_on_side[SbSideLo]);
  c_sb_removed_hi: cover property (@(posedge clk) disable iff (!rst_n) tb_top_pkg::sb_removed_on_side[SbSideHi]);
  c_sb_missing_timeout: cover property (@(posedge clk) disable iff (!rst_n) |tb_top_pkg::sb_missing_by_timeout);
  c_sb_missing_newer: cover property (@(posedge clk) disable iff (!rst_n) |tb_top_pkg::sb_missing_by_newer);
  c_sb_rx_bad: cover property (@(posedge clk) disable iff (!rst_n) |stat.sb_rx_bad);
  c_sb_rx_lost: cover property (@(posedge clk) disable iff (!rst_n) |stat.sb_rx_lost);
  c_sb_cap: cover property (@(posedge clk) disable iff (!rst_n)
      (sb_marker_out[SbSideLo] && sb_marker[SbSideLo].count == SbCountW'(SbCap)) ||
      (sb_marker_out[SbSideHi] && sb_marker[SbSideHi].count == SbCountW'(SbCap)));
  c_sb_dropped_marker: cover property (@(posedge clk) disable iff (!rst_n)
      (sb_marker_out[SbSideLo] && sb_marker[SbSideLo].dropped) ||
      (sb_marker_out[SbSideHi] && sb_marker[SbSideHi].dropped));
endmodule
