// Chosen window and mean layout wrapper

module otf_syn_pvfind_vertex
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter  int unsigned NUM_BINS = 64,
    localparam int unsigned BinW     = $clog2(NUM_BINS)
) (
    input logic clk,
    input pv_bin_t [NUM_BINS-1:0] histogram,
    input logic [PvWindowW-1:0] search_window,
    input logic [PvShiftW-1:0] search_shift,
    input logic [PvSumW-1:0] search_min_sum,
    input logic [PvSumW-1:0] best_sum,
    input logic [BinW-1:0] best_index,
    output logic signed [PvZW-1:0] vtx_z0,
    output logic [PvSumW-1:0] vtx_sum,
    output logic [PvCountW-1:0] vtx_tracks,
    output logic no_vertex
);

  logic [PvWeightSumW-1:0] weight_sum;
  logic [PvMomentW-1:0] moment;
  logic [PvCountW-1:0] tracks;
  logic [PvLeadW-1:0] lead;

  // Instances and connections as in otf_pvfind
  otf_pvfind_pick #(
      .NUM_BINS(NUM_BINS)
  ) u_pick (
      .clk       (clk),
      .histogram (histogram),
      .index     (best_index),
      .window    (search_window),
      .shift     (search_shift),
      .weight_sum(weight_sum),
      .moment    (moment),
      .tracks    (tracks),
      .lead      (lead)
  );

  otf_pvfind_mean #(
      .NUM_BINS(NUM_BINS)
  ) u_mean (
      .clk       (clk),
      .weight_sum(weight_sum),
      .moment    (moment),
      .lead      (lead),
      .index     (best_index),
      .shift     (search_shift),
      .window_sum(best_sum),
      .tracks    (tracks),
      .min_sum   (search_min_sum),
      .vtx_z0    (vtx_z0),
      .vtx_sum   (vtx_sum),
      .vtx_tracks(vtx_tracks),
      .no_vertex (no_vertex)
  );

endmodule
