// Primary-vertex finder and track output port

module otf_pvfind
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    // Histogram bins, fewer only in the reduced layout
    parameter int unsigned NUM_BINS = PvBins
) (
    input  logic                      clk,
    input  logic                      rst_n,
           otf_cfg_if.unit            cfg,
           otf_word_if.dst            in,
    output logic           [OutW-1:0] out_tdata,
    output logic                      out_tvalid,
    output logic                      out_tlast,
    input  logic                      out_tready,
    output stat_t                     stat,
    output logic                      idle
);

  localparam int unsigned BinW = $clog2(NUM_BINS);
  localparam int unsigned SearchDepth = PvHistLatency + PvWindowLatency + PvMaxLatency + PvPickLatency +
      PvMeanLatency;

  // Take 64, 128 or 256 bins, the sizes that the bin placement, the pick's shifter and the mean's low edge allow
  if (!(NUM_BINS inside {64, 128, 256})) begin : g_bins_check
    $error("otf_pvfind: NUM_BINS must be 64, 128 or 256");
  end

  // The result is read in the cycle before the trailer is offered
  if (SearchDepth > PvSearchLatency - 1) begin : g_latency_check
    $error(
        "otf_pvfind: the search needs %0d cycles, more than PvSearchLatency allows", SearchDepth
    );
  end

  // Word and trailer control
  logic hist_clear;
  logic hist_valid;
  logic signed [15:0] hist_z0;
  logic signed [15:0] hist_qopt;
  logic hist_sat;
  logic [PvShiftW-1:0] hist_shift;
  logic [PvBuckets-1:0][PvWeightW-1:0] hist_weights;
  logic [PvWindowW-1:0] search_window;
  logic [PvShiftW-1:0] search_shift;
  logic [PvSumW-1:0] search_min_sum;

  // Search
  pv_bin_t [NUM_BINS-1:0] histogram;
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
  logic signed [PvZW-1:0] vtx_z0;
  logic [PvSumW-1:0] vtx_sum;
  logic [PvCountW-1:0] vtx_tracks;
  logic no_vertex;

  otf_pvfind_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in            (in),
      .out_tdata     (out_tdata),
      .out_tvalid    (out_tvalid),
      .out_tlast     (out_tlast),
      .out_tready    (out_tready),
      .stat          (stat),
      .idle          (idle),
      .hist_clear    (hist_clear),
      .hist_valid    (hist_valid),
      .hist_z0       (hist_z0),
      .hist_qopt     (hist_qopt),
      .hist_sat      (hist_sat),
      .hist_shift    (hist_shift),
      .hist_weights  (hist_weights),
      .search_window (search_window),
      .search_shift  (search_shift),
      .search_min_sum(search_min_sum),
      .vtx_z0        (vtx_z0),
      .vtx_sum       (vtx_sum),
      .vtx_tracks    (vtx_tracks),
      .no_vertex     (no_vertex)
  );

  otf_pvfind_hist #(
      .NUM_BINS(NUM_BINS)
  ) u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (hist_clear),
      .track_valid(hist_valid),
      .z0         (hist_z0),
      .qopt       (hist_qopt),
      .sat        (hist_sat),
      .shift      (hist_shift),
      .weights    (hist_weights),
      .histogram  (histogram)
  );

  // Search the histogram
  // The search runs every cycle on the held histogram, which is stable from the trailer's last bin update
  // until the clear, and its result is read once the fixed latency has passed.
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
