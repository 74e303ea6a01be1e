// Fitted tracks toward the refit and select stages

interface otf_track_if;
  import otf_pkg::*;

  logic valid;
  logic ready;
  track_t trk;

  modport src(output valid, trk, input ready);
  modport dst(input valid, trk, output ready);
endinterface
