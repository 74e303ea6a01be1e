// Vertex finder synthesis wrapper

module otf_syn_pvfind
  import otf_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic  [     1:0][ PvShiftW-1:0]                cfg_pv_bin_shift,
    input  logic  [     1:0][PvWindowW-1:0]                cfg_pv_window,
    input  logic  [     1:0][   PvSumW-1:0]                cfg_pv_min_sum,
    input  logic  [     1:0][PvBuckets-1:0][PvWeightW-1:0] cfg_pv_weight,
    input  logic                                           in_valid,
    output logic                                           in_ready,
    input  logic  [OutW-1:0]                               in_word,
    input  logic                                           in_bank,
    output logic  [OutW-1:0]                               out_tdata,
    output logic                                           out_tvalid,
    output logic                                           out_tlast,
    input  logic                                           out_tready,
    output stat_t                                          stat,
    output logic                                           idle
);

  otf_cfg_if cfg_if ();
  otf_word_if in_if ();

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

  otf_pvfind u_pvfind (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_if),
      .in        (in_if),
      .out_tdata (out_tdata),
      .out_tvalid(out_tvalid),
      .out_tlast (out_tlast),
      .out_tready(out_tready),
      .stat      (stat),
      .idle      (idle)
  );

endmodule
