// Sideband link between neighbouring sector chips

interface otf_sb_if;
  import otf_pkg::*;

  logic valid;
  logic last;
  logic [SbW-1:0] data;

  modport src(output valid, last, data);
  modport dst(input valid, last, data);
endinterface
