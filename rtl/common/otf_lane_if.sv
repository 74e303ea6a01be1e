// Lane hits from ingress to geom

interface otf_lane_if;
  import otf_pkg::*;

  logic [NumLayers-1:0] valid;
  lane_hit_t [NumLayers-1:0] hit;
  logic hbuf;
  logic bank;
  logic eoe;

  modport src(output valid, hit, hbuf, bank, eoe);
  modport dst(input valid, hit, hbuf, bank, eoe);
endinterface
