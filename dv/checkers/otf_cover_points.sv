// Cover points of the verification plan

module otf_cover_points
  import otf_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input stat_t        stat,
    input logic         out_valid,
    input logic         out_ready,
    input logic [127:0] out_data
);

  track_word_t   word;
  trailer_word_t trailer;
  logic          track_out;
  logic          trailer_out;

  assign word        = track_word_t'(out_data);
  assign trailer     = trailer_word_t'(out_data);
  assign track_out   = out_valid && out_ready && !word.is_trailer;
  assign trailer_out = out_valid && out_ready && trailer.is_trailer;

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
endmodule
