// Vertex finder control and histogram layout wrapper

module otf_syn_pvfind_front
  import otf_pkg::*, otf_pvfind_pkg::*;
#(
    parameter int unsigned NUM_BINS = 64
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic        [          1:0][ PvShiftW-1:0]                cfg_pv_bin_shift,
    input  logic        [          1:0][PvWindowW-1:0]                cfg_pv_window,
    input  logic        [          1:0][   PvSumW-1:0]                cfg_pv_min_sum,
    input  logic        [          1:0][PvBuckets-1:0][PvWeightW-1:0] cfg_pv_weight,
    input  logic                                                      in_valid,
    output logic                                                      in_ready,
    input  logic        [     OutW-1:0]                               in_word,
    input  logic                                                      in_bank,
    output logic        [     OutW-1:0]                               out_tdata,
    output logic                                                      out_tvalid,
    output logic                                                      out_tlast,
    input  logic                                                      out_tready,
    output stat_t                                                     stat,
    output logic                                                      idle,
    output pv_bin_t     [ NUM_BINS-1:0]                               histogram,
    output logic        [PvWindowW-1:0]                               search_window,
    output logic        [ PvShiftW-1:0]                               search_shift,
    output logic        [   PvSumW-1:0]                               search_min_sum,
    input  logic signed [     PvZW-1:0]                               vtx_z0,
    input  logic        [   PvSumW-1:0]                               vtx_sum,
    input  logic        [ PvCountW-1:0]                               vtx_tracks,
    input  logic                                                      no_vertex
);

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();

  // Track words from the control to the histogram
  logic hist_clear;
  logic hist_valid;
  logic signed [15:0] hist_z0;
  logic signed [15:0] hist_qopt;
  logic hist_sat;
  logic [PvShiftW-1:0] hist_shift;
  logic [PvBuckets-1:0][PvWeightW-1:0] hist_weights;

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = '0;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].pv_bin_shift = cfg_pv_bin_shift[b];
      cfg_if.bank[b].pv_window = cfg_pv_window[b];
      cfg_if.bank[b].pv_min_sum = cfg_pv_min_sum[b];
      cfg_if.bank[b].pv_weight = cfg_pv_weight[b];
    end
  end

  // Words from the sideband unit
  assign in_if.valid = in_valid;
  assign in_if.word = in_word;
  assign in_if.bank = in_bank;
  assign in_ready = in_if.ready;

  otf_pvfind_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_if),
      .in            (in_if),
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

endmodule
