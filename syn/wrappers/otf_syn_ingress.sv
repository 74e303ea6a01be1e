// Ingress synthesis wrapper

module otf_syn_ingress
  import otf_pkg::*;
#(
    parameter int unsigned NUM_LINKS = NumLinks
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic       [ NUM_LINKS-1:0][   LinkW-1:0] link_tdata,
    input  logic       [ NUM_LINKS-1:0]               link_valid,
    input  logic       [ NUM_LINKS-1:0]               link_tlast,
    input  logic                                      cfg_enable,
    input  logic                                      cfg_active_bank,
    input  logic       [GeomBlocks-1:0][  LayerW-1:0] cfg_blk_layer,
    input  logic       [           1:0][NumLinks-1:0] cfg_link_enable,
    input  logic       [           1:0][        15:0] cfg_marker_timeout,
    output logic       [ NumLayers-1:0]               lane_valid,
    output lane_hit_t  [ NumLayers-1:0]               lane_hit,
    output logic                                      lane_hbuf,
    output logic                                      lane_bank,
    output logic                                      lane_eoe,
    output logic                                      ev_valid,
    input  logic                                      ev_ready,
    output event_rec_t                                ev_rec,
    input  logic                                      fill_hold,
    input  logic                                      fill_ready,
    input  logic                                      fill_release_valid,
    input  logic                                      fill_release_buf,
    output stat_t                                     stat,
    output logic                                      idle
);

  otf_cfg_if cfg_if ();
  otf_lane_if lane_if ();
  otf_event_if ev_if ();
  otf_fill_ctl_if fill_if ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = cfg_enable;
  assign cfg_if.active_bank = cfg_active_bank;
  assign cfg_if.blk_layer = cfg_blk_layer;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].link_enable = cfg_link_enable[b];
      cfg_if.bank[b].marker_timeout = cfg_marker_timeout[b];
    end
  end

  // Lane hits out
  assign lane_valid = lane_if.valid;
  assign lane_hit = lane_if.hit;
  assign lane_hbuf = lane_if.hbuf;
  assign lane_bank = lane_if.bank;
  assign lane_eoe = lane_if.eoe;

  // Event records out
  assign ev_valid = ev_if.valid;
  assign ev_rec = ev_if.rec;
  assign ev_if.ready = ev_ready;

  // Fill control in
  assign fill_if.hold = fill_hold;
  assign fill_if.ready = fill_ready;
  assign fill_if.release_valid = fill_release_valid;
  assign fill_if.release_buf = fill_release_buf;

  otf_ingress #(
      .NUM_LINKS(NUM_LINKS)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_tdata(link_tdata),
      .link_valid(link_valid),
      .link_tlast(link_tlast),
      .cfg       (cfg_if),
      .lane      (lane_if),
      .ev        (ev_if),
      .fill      (fill_if),
      .stat      (stat),
      .idle      (idle)
  );

endmodule
