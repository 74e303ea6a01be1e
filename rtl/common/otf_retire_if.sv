// Candidate retirements from select to egress

interface otf_retire_if;
  import otf_pkg::*;

  logic valid;
  logic ready;
  retire_t ret;

  modport src(output valid, ret, input ready);
  modport dst(input valid, ret, output ready);
endinterface
