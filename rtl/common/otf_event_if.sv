// Event records from ingress to the scan

interface otf_event_if;
  import otf_pkg::*;

  logic valid;
  logic ready;
  event_rec_t rec;

  modport src(output valid, rec, input ready);
  modport dst(input valid, rec, output ready);
endinterface
