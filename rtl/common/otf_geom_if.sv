// Converted hits from geom to the hitstore and the Hough array

interface otf_geom_if;
  import otf_pkg::*;

  logic [NumLayers-1:0] valid;
  logic [NumLayers-1:0][HitIdxW-1:0] idx;
  gpos_t [NumLayers-1:0] pos;
  ht_hit_t [NumLayers-1:0] ht;
  logic hbuf;
  logic eoe;

  modport src(output valid, idx, pos, ht, hbuf, eoe);
  modport hitstore(input valid, idx, pos, hbuf);
  modport hough(input valid, ht, hbuf, eoe);
endinterface
