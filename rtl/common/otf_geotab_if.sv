// Geometry table access from otf_cfg to otf_geom

interface otf_geotab_if;
  import otf_pkg::*;

  logic req;
  logic we;
  logic [ModuleW-1:0] addr;
  logic [GeomEntryW-1:0] wdata;
  logic rvalid;
  logic [GeomEntryW-1:0] rdata;

  modport cfg(output req, we, addr, wdata, input rvalid, rdata);
  modport geom(input req, we, addr, wdata, output rvalid, rdata);
endinterface
