// Hitstore reads from the scan

interface otf_hs_rd_if;
  import otf_pkg::*;

  logic [NumHsBanks-1:0] en;
  logic hbuf;
  logic [NumHsBanks-1:0][HsAddrW-1:0] addr;
  logic [NumHsBanks-1:0][HsWordW-1:0] data;

  modport scan(output en, hbuf, addr, input data);
  modport hitstore(input en, hbuf, addr, output data);
endinterface
