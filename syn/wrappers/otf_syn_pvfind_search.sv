// Vertex search layout wrapper

module otf_syn_pvfind_search
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter  int unsigned NUM_BINS = 64,
    localparam int unsigned BinW     = $clog2(NUM_BINS)
) (
    input  logic                        clk,
    input  pv_bin_t     [ NUM_BINS-1:0] histogram,
    input  logic        [PvWindowW-1:0] search_window,
    input  logic        [ PvShiftW-1:0] search_shift,
    input  logic        [   PvSumW-1:0] search_min_sum,
    output logic signed [     PvZW-1:0] vtx_z0,
    output logic        [   PvSumW-1:0] vtx_sum,
    output logic        [ PvCountW-1:0] vtx_tracks,
    output logic                        no_vertex
);

  logic [NUM_BINS-1:0][PvSumW-1:0] window_sums;
  logic [NUM_BINS-1:0][BinW-1:0] window_index;
  logic [NUM_BINS/4-1:0][PvSumW-1:0] max1_sum;
  logic [NUM_BINS/4-1:0][BinW-1:0] max1_index;
  logic [NUM_BINS/16-1:0][PvSumW-1:0] max2_sum;
  logic [NUM_BINS/16-1:0][BinW-1:0] max2_index;
  logic [NUM_BINS/64-1:0][PvSumW-1:0] max3_sum;
  logic [NUM_BINS/64-1:0][BinW-1:0] max3_index;
  logic [0:0][PvSumW-1:0] best_sum;
  logic [0:0][BinW-1:0] best_index;
  logic [PvWeightSumW-1:0] weight_sum;
  logic [PvMomentW-1:0] moment;
  logic [PvCountW-1:0] tracks;
  logic [PvLeadW-1:0] lead;

  // Instances and connections as in otf_pvfind
  otf_pvfind_window #(
      .NUM_BINS(NUM_BINS)
  ) u_window (
      .clk   (clk),
      .histogram  (histogram),
      .window(search_window),
      .sums  (window_sums)
  );

  for (genvar i = 0; i < NUM_BINS; i++) begin : g_index
    assign window_index[i] = BinW'(i);
  end

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS),
      .INDEX_W(BinW)
  ) u_max1 (
      .clk      (clk),
      .in_sum   (window_sums),
      .in_index (window_index),
      .out_sum  (max1_sum),
      .out_index(max1_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 4),
      .INDEX_W(BinW)
  ) u_max2 (
      .clk      (clk),
      .in_sum   (max1_sum),
      .in_index (max1_index),
      .out_sum  (max2_sum),
      .out_index(max2_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 16),
      .INDEX_W(BinW)
  ) u_max3 (
      .clk      (clk),
      .in_sum   (max2_sum),
      .in_index (max2_index),
      .out_sum  (max3_sum),
      .out_index(max3_index)
  );

  otf_pvfind_max #(
      .NUM_IN (NUM_BINS / 64),
      .INDEX_W(BinW)
  ) u_max4 (
      .clk      (clk),
      .in_sum   (max3_sum),
      .in_index (max3_index),
      .out_sum  (best_sum),
      .out_index(best_index)
  );

  otf_pvfind_pick #(
      .NUM_BINS(NUM_BINS)
  ) u_pick (
      .clk       (clk),
      .histogram (histogram),
      .index     (best_index[0]),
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
      .index     (best_index[0]),
      .shift     (search_shift),
      .window_sum(best_sum[0]),
      .tracks    (tracks),
      .min_sum   (search_min_sum),
      .vtx_z0    (vtx_z0),
      .vtx_sum   (vtx_sum),
      .vtx_tracks(vtx_tracks),
      .no_vertex (no_vertex)
  );

endmodule
