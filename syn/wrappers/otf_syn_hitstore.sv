// Hitstore synthesis wrapper

module otf_syn_hitstore
  import otf_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic  [ NumLayers-1:0]              geo_valid,
    input  logic  [ NumLayers-1:0][HitIdxW-1:0] geo_idx,
    input  gpos_t [ NumLayers-1:0]              geo_pos,
    input  logic                                geo_hbuf,
    input  logic  [NumHsBanks-1:0]              hs_en,
    input  logic                                hs_hbuf,
    input  logic  [NumHsBanks-1:0][HsAddrW-1:0] hs_addr,
    output logic  [NumHsBanks-1:0][HsWordW-1:0] hs_data
);

  otf_geom_if geo_if ();
  otf_hs_rd_if hs_if ();

  // Converted hits in
  assign geo_if.valid = geo_valid;
  assign geo_if.idx = geo_idx;
  assign geo_if.pos = geo_pos;
  assign geo_if.ht = '0;
  assign geo_if.hbuf = geo_hbuf;
  assign geo_if.eoe = 1'b0;

  // Scan reads
  assign hs_if.en = hs_en;
  assign hs_if.hbuf = hs_hbuf;
  assign hs_if.addr = hs_addr;
  assign hs_data = hs_if.data;

  otf_hitstore u_hitstore (
      .clk  (clk),
      .rst_n(rst_n),
      .geo  (geo_if),
      .hs   (hs_if)
  );

endmodule
