// Geom synthesis wrapper

module otf_syn_geom
  import otf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic      [GeomBlocks-1:0][ LayerW-1:0] cfg_blk_layer,
    input  logic      [           1:0][   PhiW-1:0] cfg_sector_phi,
    input  logic      [           1:0][RadiusW-1:0] cfg_ref_radius,
    input  logic      [           1:0][       15:0] cfg_phi_row_scale,
    input  logic      [           1:0][       15:0] cfg_col_step_scale,
    input  logic      [           1:0][        2:0] cfg_bend_tol,
    input  logic                                    geotab_req,
    input  logic                                    geotab_we,
    input  logic      [   ModuleW-1:0]              geotab_addr,
    input  logic      [GeomEntryW-1:0]              geotab_wdata,
    output logic                                    geotab_rvalid,
    output logic      [GeomEntryW-1:0]              geotab_rdata,
    input  logic      [ NumLayers-1:0]              lane_valid,
    input  lane_hit_t [ NumLayers-1:0]              lane_hit,
    input  logic                                    lane_hbuf,
    input  logic                                    lane_bank,
    input  logic                                    lane_eoe,
    output logic      [ NumLayers-1:0]              geo_valid,
    output logic      [ NumLayers-1:0][HitIdxW-1:0] geo_idx,
    output gpos_t     [ NumLayers-1:0]              geo_pos,
    output ht_hit_t   [ NumLayers-1:0]              geo_ht,
    output logic                                    geo_hbuf,
    output logic                                    geo_eoe,
    output logic                                    idle
);

  otf_cfg_if cfg_if ();
  otf_geotab_if geotab_if ();
  otf_lane_if lane_if ();
  otf_geom_if geo_if ();

  // Configuration fields read by the unit, the rest tied off
  assign cfg_if.enable = 1'b0;
  assign cfg_if.active_bank = 1'b0;
  assign cfg_if.blk_layer = cfg_blk_layer;
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      cfg_if.bank[b] = '0;
      cfg_if.bank[b].sector_phi = cfg_sector_phi[b];
      cfg_if.bank[b].ref_radius = cfg_ref_radius[b];
      cfg_if.bank[b].phi_row_scale = cfg_phi_row_scale[b];
      cfg_if.bank[b].col_step_scale = cfg_col_step_scale[b];
      cfg_if.bank[b].bend_tol = cfg_bend_tol[b];
    end
  end

  // Geometry table access
  assign geotab_if.req = geotab_req;
  assign geotab_if.we = geotab_we;
  assign geotab_if.addr = geotab_addr;
  assign geotab_if.wdata = geotab_wdata;
  assign geotab_rvalid = geotab_if.rvalid;
  assign geotab_rdata = geotab_if.rdata;

  // Lane hits in
  assign lane_if.valid = lane_valid;
  assign lane_if.hit = lane_hit;
  assign lane_if.hbuf = lane_hbuf;
  assign lane_if.bank = lane_bank;
  assign lane_if.eoe = lane_eoe;

  // Converted hits out
  assign geo_valid = geo_if.valid;
  assign geo_idx = geo_if.idx;
  assign geo_pos = geo_if.pos;
  assign geo_ht = geo_if.ht;
  assign geo_hbuf = geo_if.hbuf;
  assign geo_eoe = geo_if.eoe;

  otf_geom u_geom (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg_if),
      .geotab(geotab_if),
      .lane  (lane_if),
      .geo   (geo_if),
      .idle  (idle)
  );

endmodule
